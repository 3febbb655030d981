// ASAP7 register-file shapes, included inside erf_ram_1r1w after erf_asap7_tiling.vh
localparam ERF_RF_KINDS = 3;

function integer erf_rf_depth;
  input integer kind;
  begin
    case (kind)
      0: erf_rf_depth = 128;
      1: erf_rf_depth = 32;
      default: erf_rf_depth = 64;
    endcase
  end
endfunction

function integer erf_rf_width;
  input integer kind;
  begin
    case (kind)
      0: erf_rf_width = 64;
      1: erf_rf_width = 46;
      default: erf_rf_width = 64;
    endcase
  end
endfunction

// outline in 0.01 um
function integer erf_rf_outline_x;
  input integer kind;
  begin
    case (kind)
      0: erf_rf_outline_x = 836;
      1: erf_rf_outline_x = 608;
      default: erf_rf_outline_x = 836;
    endcase
  end
endfunction

function integer erf_rf_outline_y;
  input integer kind;
  begin
    case (kind)
      0: erf_rf_outline_y = 3360;
      1: erf_rf_outline_y = 1680;
      default: erf_rf_outline_y = 2800;
    endcase
  end
endfunction

// cheapest shape by the tiling rule
function integer erf_rf_pick;
  input integer words;
  input integer bits;
  integer kind;
  integer cost;
  integer best_cost;
  integer best_tiles;
  begin
    erf_rf_pick = 0;
    best_cost = 0;
    best_tiles = 0;
    for (kind = 0; kind < ERF_RF_KINDS; kind = kind + 1) begin
      cost = erf_tiling_cost(words, bits, erf_rf_depth(kind), erf_rf_width(kind), erf_rf_outline_x(kind),
                             erf_rf_outline_y(kind));
      if (kind == 0 || cost < best_cost ||
          (cost == best_cost && erf_tiling_count(words, bits, erf_rf_depth(kind), erf_rf_width(kind)) < best_tiles)) begin
        erf_rf_pick = kind;
        best_cost = cost;
        best_tiles = erf_tiling_count(words, bits, erf_rf_depth(kind), erf_rf_width(kind));
      end
    end
  end
endfunction
