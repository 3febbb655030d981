// ASAP7 single-port macro shapes, included inside erf_ram_sp after erf_asap7_tiling.vh
localparam ERF_SP_KINDS = 15;

function integer erf_sp_depth;
  input integer kind;
  begin
    case (kind)
      0: erf_sp_depth = 128;
      1: erf_sp_depth = 2048;
      2: erf_sp_depth = 256;
      3: erf_sp_depth = 256;
      4: erf_sp_depth = 256;
      5: erf_sp_depth = 64;
      6: erf_sp_depth = 64;
      7: erf_sp_depth = 64;
      8: erf_sp_depth = 64;
      9: erf_sp_depth = 256;
      10: erf_sp_depth = 256;
      11: erf_sp_depth = 32;
      12: erf_sp_depth = 512;
      13: erf_sp_depth = 64;
      default: erf_sp_depth = 64;
    endcase
  end
endfunction

function integer erf_sp_width;
  input integer kind;
  begin
    case (kind)
      0: erf_sp_width = 64;
      1: erf_sp_width = 39;
      2: erf_sp_width = 256;
      3: erf_sp_width = 32;
      4: erf_sp_width = 34;
      5: erf_sp_width = 21;
      6: erf_sp_width = 25;
      7: erf_sp_width = 256;
      8: erf_sp_width = 28;
      9: erf_sp_width = 128;
      10: erf_sp_width = 64;
      11: erf_sp_width = 46;
      12: erf_sp_width = 8;
      13: erf_sp_width = 20;
      default: erf_sp_width = 22;
    endcase
  end
endfunction

// outline in 0.01 um
function integer erf_sp_outline_x;
  input integer kind;
  begin
    case (kind)
      0: erf_sp_outline_x = 1672;
      1: erf_sp_outline_x = 2033;
      2: erf_sp_outline_x = 3325;
      3: erf_sp_outline_x = 836;
      4: erf_sp_outline_x = 893;
      5: erf_sp_outline_x = 551;
      6: erf_sp_outline_x = 1311;
      7: erf_sp_outline_x = 3325;
      8: erf_sp_outline_x = 1463;
      9: erf_sp_outline_x = 1672;
      10: erf_sp_outline_x = 1672;
      11: erf_sp_outline_x = 608;
      12: erf_sp_outline_x = 418;
      13: erf_sp_outline_x = 532;
      default: erf_sp_outline_x = 589;
    endcase
  end
endfunction

function integer erf_sp_outline_y;
  input integer kind;
  begin
    case (kind)
      0: erf_sp_outline_y = 2160;
      1: erf_sp_outline_y = 16660;
      2: erf_sp_outline_y = 8400;
      3: erf_sp_outline_y = 4200;
      4: erf_sp_outline_y = 4200;
      5: erf_sp_outline_y = 1120;
      6: erf_sp_outline_y = 600;
      7: erf_sp_outline_y = 4680;
      8: erf_sp_outline_y = 600;
      9: erf_sp_outline_y = 8400;
      10: erf_sp_outline_y = 4200;
      11: erf_sp_outline_y = 1120;
      12: erf_sp_outline_y = 4200;
      13: erf_sp_outline_y = 1120;
      default: erf_sp_outline_y = 1120;
    endcase
  end
endfunction

// cheapest shape by the tiling rule
function integer erf_sp_pick;
  input integer words;
  input integer bits;
  integer kind;
  integer cost;
  integer best_cost;
  integer best_tiles;
  begin
    erf_sp_pick = 0;
    best_cost = 0;
    best_tiles = 0;
    for (kind = 0; kind < ERF_SP_KINDS; kind = kind + 1) begin
      cost = erf_tiling_cost(words, bits, erf_sp_depth(kind), erf_sp_width(kind), erf_sp_outline_x(kind),
                             erf_sp_outline_y(kind));
      if (kind == 0 || cost < best_cost ||
          (cost == best_cost && erf_tiling_count(words, bits, erf_sp_depth(kind), erf_sp_width(kind)) < best_tiles)) begin
        erf_sp_pick = kind;
        best_cost = cost;
        best_tiles = erf_tiling_count(words, bits, erf_sp_depth(kind), erf_sp_width(kind));
      end
    end
  end
endfunction
