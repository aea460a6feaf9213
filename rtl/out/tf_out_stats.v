// Per-queue 64-bit statistics counted from the accepted job end reports. The
// report is registered first, then one shared set of adders updates the
// counters of its queue.
module tf_out_stats (
    input clk,
    input rst_n,

    input        end_accept,
    input [ 2:0] end_queue,
    input [ 3:0] end_status,
    input [ 4:0] end_half_iterations,
    input [31:0] end_cycles,

    input [7:0] stat_clear,

    input  [ 2:0] stat_queue,
    input  [ 1:0] stat_select,
    output [63:0] stat_value
);

  `include "tf_defs.vh"

  localparam [1:0] STAT_JOBS = 2'd0;
  localparam [1:0] STAT_ITERS = 2'd1;
  localparam [1:0] STAT_CRC_FAIL = 2'd2;

  // registered report
  reg        out_report_valid;
  reg [ 2:0] out_report_queue;
  reg        out_report_crc_fail;
  reg [ 4:0] out_report_half_iterations;
  reg [31:0] out_report_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_report_valid           <= 1'b0;
      out_report_queue           <= 3'd0;
      out_report_crc_fail        <= 1'b0;
      out_report_half_iterations <= 5'd0;
      out_report_cycles          <= 32'd0;
    end else begin
      out_report_valid <= end_accept;
      if (end_accept) begin
        out_report_queue           <= end_queue;
        out_report_crc_fail        <= (end_status == TF_STATUS_CRC_FAIL);
        out_report_half_iterations <= end_half_iterations;
        out_report_cycles          <= end_cycles;
      end
    end
  end

  // counters, queue q counter c at index 4 q + c
  reg [63:0] out_counter[0:31];
  wire [4:0] out_base = {out_report_queue, 2'd0};
  wire [63:0] out_jobs_next = out_counter[out_base] + 64'd1;
  wire [63:0] out_iters_next = out_counter[out_base+5'd1] + {59'd0, out_report_half_iterations};
  wire [63:0] out_crc_next = out_counter[out_base+5'd2] + {63'd0, out_report_crc_fail};
  wire [63:0] out_cycles_next = out_counter[out_base+5'd3] + {32'd0, out_report_cycles};

  always @(posedge clk or negedge rst_n) begin : p_counters
    integer counter;
    if (!rst_n) begin
      for (counter = 0; counter < 32; counter = counter + 1) begin
        out_counter[counter] <= 64'd0;
      end
    end else begin
      for (counter = 0; counter < 32; counter = counter + 1) begin
        if (stat_clear[counter[4:2]]) begin
          out_counter[counter] <= 64'd0;
        end else if (out_report_valid && out_report_queue == counter[4:2]) begin
          case (counter[1:0])
            STAT_JOBS: out_counter[counter] <= out_jobs_next;
            STAT_ITERS: out_counter[counter] <= out_iters_next;
            STAT_CRC_FAIL: out_counter[counter] <= out_crc_next;
            default: out_counter[counter] <= out_cycles_next;
          endcase
        end
      end
    end
  end

  // read port, one cycle
  reg [63:0] out_stat_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stat_value <= 64'd0;
    end else begin
      out_stat_value <= out_counter[{stat_queue, stat_select}];
    end
  end

  assign stat_value = out_stat_value;

endmodule
