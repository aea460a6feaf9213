// tf_ram_1r1w tiled from ASAP7 register-file macros
`ifdef TF_ASAP7_MACROS
module tf_ram_macro_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                   clk,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] write_address,
    input  [     WIDTH-1:0] write_data,
    input                   read_enable,
    input  [ADDR_WIDTH-1:0] read_address,
    output [     WIDTH-1:0] read_data
);

  `include "tf_ram_macros.vh"

  localparam MACRO = best_macro(DEPTH, WIDTH, 1);
  localparam TILE_DEPTH = macro_depth(MACRO);
  localparam TILE_WIDTH = macro_width(MACRO);
  localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam ROWS = tile_rows(MACRO, DEPTH);
  localparam COLUMNS = tile_columns(MACRO, WIDTH);
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = TILE_ADDR_WIDTH + ROW_WIDTH;

  wire [ADDR_WIDTH+PAD_WIDTH-1:0] write_address_padded;
  wire [ADDR_WIDTH+PAD_WIDTH-1:0] read_address_padded;
  wire [ROW_WIDTH-1:0] write_row_select;
  wire [ROW_WIDTH-1:0] read_row_select;
  wire [COLUMNS*TILE_WIDTH-1:0] write_data_padded;
  wire [COLUMNS*TILE_WIDTH-1:0] row_read_data[0:ROWS-1];
  wire [WIDTH-1:0] read_data_selected;
  reg read_pending;
  reg [ROW_WIDTH-1:0] read_row;
  reg [WIDTH-1:0] read_data_held;

  assign write_address_padded = {{PAD_WIDTH{1'b0}}, write_address};
  assign read_address_padded = {{PAD_WIDTH{1'b0}}, read_address};
  assign write_row_select = write_address_padded[TILE_ADDR_WIDTH+:ROW_WIDTH];
  assign read_row_select = read_address_padded[TILE_ADDR_WIDTH+:ROW_WIDTH];
  assign write_data_padded = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, write_data};

  genvar row;
  genvar column;
  for (row = 0; row < ROWS; row = row + 1) begin : g_row
    localparam [ROW_WIDTH-1:0] ROW_INDEX = row;
    wire row_write_enable;
    wire row_read_enable;

    assign row_write_enable = write_enable & (write_row_select == ROW_INDEX);
    assign row_read_enable  = read_enable & (read_row_select == ROW_INDEX);

    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      case (MACRO)
        15: begin : g_fakeregfile_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (write_address_padded[TILE_ADDR_WIDTH-1:0]),
              .wdata_in (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_address_padded[TILE_ADDR_WIDTH-1:0]),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        16: begin : g_fakeregfile_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (write_address_padded[TILE_ADDR_WIDTH-1:0]),
              .wdata_in (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_address_padded[TILE_ADDR_WIDTH-1:0]),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
        default:
        begin : g_fakeregfile_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (write_address_padded[TILE_ADDR_WIDTH-1:0]),
              .wdata_in (write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_address_padded[TILE_ADDR_WIDTH-1:0]),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      endcase
    end
  end

  // The macro output is undefined after a cycle without a read, so we keep
  // the last word read in read_data_held. These flops need no reset because
  // read data is undefined until the first read anyway.
  always @(posedge clk) begin
    read_pending <= read_enable;
    if (read_enable) begin
      read_row <= read_row_select;
    end
    if (read_pending) begin
      read_data_held <= read_data_selected;
    end
  end

  assign read_data_selected = row_read_data[read_row][WIDTH-1:0];
  assign read_data = read_pending ? read_data_selected : read_data_held;

endmodule
`endif
