// Tiling rule for ASAP7 memory macros, included inside the RAM wrappers

// We tile an array with the one macro shape whose tiles cost the least placed area. A tile costs its LEF outline grown
// by the 2 um placement halo on every side, plus 50 um2 for its pin escape and its share of the output mux. Ties go to
// fewer tiles, then to the earlier shape. Outlines are in 0.01 um and costs in (0.1 um)^2.
localparam ERF_HALO = 400;
localparam ERF_TILE_OVERHEAD = 5000;

// placed cost of an array of words x bits on tiles of one shape
function integer erf_tiling_cost;
  input integer words;
  input integer bits;
  input integer macro_depth;
  input integer macro_width;
  input integer outline_x;
  input integer outline_y;
  integer tiles;
  integer tile_area;
  begin
    tiles = ((words + macro_depth - 1) / macro_depth) * ((bits + macro_width - 1) / macro_width);
    tile_area = (outline_x + ERF_HALO) * (outline_y + ERF_HALO) / 100 + ERF_TILE_OVERHEAD;
    erf_tiling_cost = tiles * tile_area;
  end
endfunction

function integer erf_tiling_count;
  input integer words;
  input integer bits;
  input integer macro_depth;
  input integer macro_width;
  begin
    erf_tiling_count = ((words + macro_depth - 1) / macro_depth) * ((bits + macro_width - 1) / macro_width);
  end
endfunction
