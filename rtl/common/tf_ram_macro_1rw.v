// tf_ram_1rw tiled from ASAP7 single-port macros
`ifdef TF_ASAP7_MACROS
module tf_ram_macro_1rw #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                   clk,
    input                   enable,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] address,
    input  [     WIDTH-1:0] write_data,
    output [     WIDTH-1:0] read_data
);

  `include "tf_ram_macros.vh"

  localparam MACRO = best_macro(DEPTH, WIDTH, 0);
  localparam TILE_DEPTH = macro_depth(MACRO);
  localparam TILE_WIDTH = macro_width(MACRO);
  localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam ROWS = tile_rows(MACRO, DEPTH);
  localparam COLUMNS = tile_columns(MACRO, WIDTH);
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = TILE_ADDR_WIDTH + ROW_WIDTH;

  wire [ADDR_WIDTH+PAD_WIDTH-1:0] address_padded;
  wire [TILE_ADDR_WIDTH-1:0] tile_address;
  wire [ROW_WIDTH-1:0] row_select;
  wire [COLUMNS*TILE_WIDTH-1:0] write_data_padded;
  wire [COLUMNS*TILE_WIDTH-1:0] row_read_data[0:ROWS-1];
  wire [WIDTH-1:0] read_data_selected;
  reg read_pending;
  reg [ROW_WIDTH-1:0] read_row;
  reg [WIDTH-1:0] read_data_held;

  assign address_padded = {{PAD_WIDTH{1'b0}}, address};
  assign tile_address = address_padded[TILE_ADDR_WIDTH-1:0];
  assign row_select = address_padded[TILE_ADDR_WIDTH+:ROW_WIDTH];
  assign write_data_padded = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, write_data};

  genvar row;
  genvar column;
  for (row = 0; row < ROWS; row = row + 1) begin : g_row
    localparam [ROW_WIDTH-1:0] ROW_INDEX = row;
    wire row_enable;

    assign row_enable = enable & (row_select == ROW_INDEX);

    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      case (MACRO)
        0: begin : g_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        1: begin : g_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        2: begin : g_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        3: begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        4: begin : g_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        5: begin : g_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        6: begin : g_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        7: begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        8: begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        9: begin : g_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        10: begin : g_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        11: begin : g_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        12: begin : g_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        13: begin : g_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        default:
        begin : g_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(tile_address),
              .wd_in  (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      endcase
    end
  end

  // The macro output is undefined after a cycle without a read, so we keep
  // the last word read in read_data_held. These flops need no reset because
  // read data is undefined until the first read anyway.
  always @(posedge clk) begin
    read_pending <= enable & ~write_enable;
    if (enable & ~write_enable) begin
      read_row <= row_select;
    end
    if (read_pending) begin
      read_data_held <= read_data_selected;
    end
  end

  assign read_data_selected = row_read_data[read_row][WIDTH-1:0];
  assign read_data = read_pending ? read_data_selected : read_data_held;

endmodule
`endif
