// Show-ahead FIFO in flops
module tf_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input                    clk,
    input                    rst_n,
    input                    clear,
    input                    in_valid,
    output                   in_ready,
    input  [      WIDTH-1:0] in_data,
    output                   out_valid,
    input                    out_ready,
    output [      WIDTH-1:0] out_data,
    output [COUNT_WIDTH-1:0] count
);

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer ENTRIES = DEPTH;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [POINTER_WIDTH-1:0] LAST_ENTRY = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = ENTRIES[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [POINTER_WIDTH-1:0] POINTER_ONE = 1;

  reg  [        WIDTH-1:0] fifo_entry       [0:DEPTH-1];
  reg  [POINTER_WIDTH-1:0] write_pointer;
  reg  [POINTER_WIDTH-1:0] read_pointer;
  reg  [  COUNT_WIDTH-1:0] entry_count;
  reg  [  COUNT_WIDTH-1:0] entry_count_next;
  reg                      fifo_full;
  reg                      fifo_valid;

  wire                     push;
  wire                     pop;

  // handshakes
  assign push      = in_valid & ~fifo_full;
  assign pop       = out_ready & fifo_valid;

  // Ready comes from a flop, so a full FIFO takes no push in the cycle it
  // is popped.
  assign in_ready  = ~fifo_full;
  assign out_valid = fifo_valid;
  assign out_data  = fifo_entry[read_pointer];
  assign count     = entry_count;

  // occupancy
  always @(*) begin
    case ({
      push, pop
    })
      2'b10:   entry_count_next = entry_count + COUNT_ONE;
      2'b01:   entry_count_next = entry_count - COUNT_ONE;
      default: entry_count_next = entry_count;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_count <= {COUNT_WIDTH{1'b0}};
      fifo_full   <= 1'b0;
      fifo_valid  <= 1'b0;
    end else if (clear) begin
      entry_count <= {COUNT_WIDTH{1'b0}};
      fifo_full   <= 1'b0;
      fifo_valid  <= 1'b0;
    end else begin
      entry_count <= entry_count_next;
      fifo_full   <= (entry_count_next == FULL_COUNT);
      fifo_valid  <= (entry_count_next != {COUNT_WIDTH{1'b0}});
    end
  end

  // pointers, wrapped by compare because DEPTH need not be a power of two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= {POINTER_WIDTH{1'b0}};
      read_pointer  <= {POINTER_WIDTH{1'b0}};
    end else if (clear) begin
      write_pointer <= {POINTER_WIDTH{1'b0}};
      read_pointer  <= {POINTER_WIDTH{1'b0}};
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} :
            write_pointer + POINTER_ONE;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? {POINTER_WIDTH{1'b0}} :
            read_pointer + POINTER_ONE;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      fifo_entry[write_pointer] <= in_data;
    end
  end

endmodule
