// ASAP7 macro table and tile choice of the RAM wrappers

// Every tile also takes a placement site, a pin channel and a leg of the read
// mux. We charge it as 150 um2 on top of its footprint, about one small macro
// with its halo, so the choice gives up a little area for far fewer macros.
localparam MACRO_COUNT = 18;
localparam MACRO_TILE_COST = 150;

// macro table, footprints in square microns including the 2 um halo
function integer macro_depth;
  input integer index;
  case (index)
    0, 1, 2, 3, 10, 11, 16: macro_depth = 64;
    4, 17: macro_depth = 128;
    5, 6, 7, 12, 13: macro_depth = 256;
    8: macro_depth = 2048;
    9, 15: macro_depth = 32;
    default: macro_depth = 512;
  endcase
endfunction

function integer macro_width;
  input integer index;
  case (index)
    0: macro_width = 21;
    1: macro_width = 25;
    2: macro_width = 28;
    3, 7: macro_width = 256;
    4, 12, 16, 17: macro_width = 64;
    5: macro_width = 32;
    6: macro_width = 34;
    8: macro_width = 39;
    9, 15: macro_width = 46;
    10: macro_width = 20;
    11: macro_width = 22;
    13: macro_width = 128;
    default: macro_width = 8;
  endcase
endfunction

function integer macro_footprint;
  input integer index;
  case (index)
    0: macro_footprint = 145;
    1: macro_footprint = 171;
    2: macro_footprint = 186;
    3: macro_footprint = 1892;
    4: macro_footprint = 530;
    5: macro_footprint = 569;
    6: macro_footprint = 595;
    7: macro_footprint = 3278;
    8: macro_footprint = 4151;
    9: macro_footprint = 153;
    10: macro_footprint = 142;
    11: macro_footprint = 150;
    12: macro_footprint = 953;
    13: macro_footprint = 1823;
    15: macro_footprint = 210;
    16: macro_footprint = 396;
    17: macro_footprint = 465;
    default: macro_footprint = 376;
  endcase
endfunction

// fakeregfile macros (15 to 17) have a read and a write port
function integer macro_two_port;
  input integer index;
  macro_two_port = (index >= 15) ? 1 : 0;
endfunction

function integer tile_rows;
  input integer index;
  input integer depth;
  tile_rows = (depth + macro_depth(index) - 1) / macro_depth(index);
endfunction

function integer tile_columns;
  input integer index;
  input integer width;
  tile_columns = (width + macro_width(index) - 1) / macro_width(index);
endfunction

function integer macro_tiles;
  input integer index;
  input integer depth;
  input integer width;
  macro_tiles = tile_rows(index, depth) * tile_columns(index, width);
endfunction

function integer macro_cost;
  input integer index;
  input integer depth;
  input integer width;
  begin
    macro_cost = macro_tiles(index, depth, width) * (macro_footprint(index) + MACRO_TILE_COST);
  end
endfunction

// least cost among the macros of the port type, ties go to fewer tiles
function integer best_macro;
  input integer depth;
  input integer width;
  input integer two_port;
  integer index;
  integer cost;
  integer best_index;
  integer best_cost;
  begin
    best_index = -1;
    best_cost  = 0;
    for (index = 0; index < MACRO_COUNT; index = index + 1) begin
      cost = macro_cost(index, depth, width);
      if (macro_two_port(index) == two_port && (best_index < 0 || cost < best_cost ||
          (cost == best_cost &&
           macro_tiles(index, depth, width) < macro_tiles(best_index, depth, width)))) begin
        best_index = index;
        best_cost  = cost;
      end
    end
    best_macro = best_index;
  end
endfunction
