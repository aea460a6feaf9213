// Byte aligner of the read stream. It keeps up to two beats and offers the
// 32 bytes from the read pointer, and the consumer takes any count up to 32
// per cycle. It pulls only the beats of the current pass, so the next pass
// starts on a beat boundary.
module tf_rr_align (
    input          clk,
    input          rst_n,
    input          clear,
    input          pull_load,
    input  [ 15:0] pull_count,
    input          beat_valid,
    output         beat_ready,
    input  [255:0] beat_data,
    output [  6:0] avail,
    output [255:0] window,
    input          consume,
    input  [  5:0] consume_count
);

  reg [255:0] align_beat_0;
  reg [255:0] align_beat_1;
  reg [1:0] align_count;
  reg [4:0] align_pointer;
  reg [15:0] align_pulls;

  wire [5:0] align_pointer_next = {1'b0, align_pointer} + (consume ? consume_count : 6'd0);
  wire align_shift = align_pointer_next[5];
  wire [1:0] align_kept = align_count - {1'b0, align_shift};
  wire align_pull = beat_valid && beat_ready;

  assign beat_ready = (align_pulls != 16'd0) && (align_kept != 2'd2);
  assign avail = {align_count, 5'd0} - {2'b00, align_pointer};

  wire [511:0] align_pair = {align_beat_1, align_beat_0};
  assign window = align_pair[{1'b0, align_pointer, 3'b000}+:256];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_count   <= 2'd0;
      align_pointer <= 5'd0;
      align_pulls   <= 16'd0;
    end else if (clear) begin
      align_count   <= 2'd0;
      align_pointer <= 5'd0;
      align_pulls   <= 16'd0;
    end else begin
      if (pull_load) begin
        align_pulls <= pull_count;
      end else if (align_pull) begin
        align_pulls <= align_pulls - 16'd1;
      end
      align_pointer <= align_pointer_next[4:0];
      align_count   <= align_kept + {1'b0, align_pull};
    end
  end

  // beats
  always @(posedge clk) begin
    if (align_shift) begin
      align_beat_0 <= align_beat_1;
    end
    if (align_pull) begin
      if (align_kept == 2'd0) begin
        align_beat_0 <= beat_data;
      end else begin
        align_beat_1 <= beat_data;
      end
    end
  end

endmodule
