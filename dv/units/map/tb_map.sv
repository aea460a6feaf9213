// MAP units of one engine against the model
`timescale 1ns / 1ps
module tb_map;

  localparam UNITS = 8;
  localparam LANES = 2;
  localparam K_MAX = 8960;
  localparam PASSES_MAX = 8;
  localparam VW = 208;
  localparam TW = 28;
  localparam LATENCY = 4;
  localparam WINDOW = 32;
  localparam SHORT_WINDOW = 64;
  localparam SHORT_SUBBLOCK = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  logic stall = 1'b0;
  logic map_start = 1'b0;
  logic map_decoder = 1'b0;
  logic map_first_pass = 1'b0;
  logic map_code = 1'b0;
  logic [1:0] map_correction = 2'd0;
  logic [4:0] map_scale = 5'd16;
  logic [10:0] map_length = 11'd5;
  logic tail_start = 1'b0;
  logic [31:0] tail_ls = '0;
  logic [31:0] tail_lp = '0;

  wire [VW-1:0] tail_beta;
  wire tail_valid;

  wire [VW-1:0] alpha_out[UNITS];
  wire [VW-1:0] beta_out[UNITS];
  wire read_valid[UNITS];
  wire read_pair[UNITS];
  wire read_segment[UNITS];
  wire [10:0] read_step[UNITS];
  wire [LANES-1:0] out_valid[UNITS];
  wire [LANES*TW-1:0] out_tag[UNITS];
  wire [LANES*9-1:0] out_extrinsic[UNITS];
  wire [LANES*8-1:0] out_ls[UNITS];
  wire [LANES*8-1:0] out_llr[UNITS];
  wire [LANES-1:0] out_hard[UNITS];
  wire done[UNITS];
  wire busy[UNITS];

  // Read data pipes, advanced in unstalled cycles, lane 1 in the upper half
  logic [LANES*25-1:0] pipe_data[UNITS][LATENCY];
  logic [LANES*TW-1:0] pipe_tag[UNITS][LATENCY];
  wire [LANES*8-1:0] read_ls[UNITS];
  wire [LANES*9-1:0] read_la[UNITS];
  wire [LANES*8-1:0] read_lp[UNITS];

  always #1 clk = ~clk;

  tf_map_tail u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .tail_start(tail_start),
      .tail_code(map_code),
      .tail_ls(tail_ls),
      .tail_lp(tail_lp),
      .tail_beta(tail_beta),
      .tail_valid(tail_valid)
  );

  // The gate-level build swaps the units in TF_GATE (a bit mask) for the
  // netlist. Icarus needs the genvar declared outside the loop.
`ifdef TF_GATE
  `define TF_MAP_UNIT tf_gate_map_slot #(.GATE((`TF_GATE >> unit) & 1))
`else
  `define TF_MAP_UNIT tf_map
`endif
  genvar unit;
  genvar lane;
  for (unit = 0; unit < UNITS; unit++) begin : g_unit
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      assign read_ls[unit][8*lane+:8] = pipe_data[unit][LATENCY-1][25*lane+:8];
      assign read_lp[unit][8*lane+:8] = pipe_data[unit][LATENCY-1][25*lane+8+:8];
      assign read_la[unit][9*lane+:9] = pipe_data[unit][LATENCY-1][25*lane+16+:9];
    end

    `TF_MAP_UNIT u_map (
        .clk(clk),
        .rst_n(rst_n),
        .map_start(map_start),
        .map_decoder(map_decoder),
        .map_first_pass(map_first_pass),
        .map_code(map_code),
        .map_correction(map_correction),
        .map_scale(map_scale),
        .map_length(map_length),
        .map_unit_first(unit == 0),
        .map_alpha_in(unit == 0 ? {VW{1'b0}} : alpha_out[(unit+UNITS-1)%UNITS]),
        .map_alpha_out(alpha_out[unit]),
        .map_beta_in(unit == UNITS - 1 ? tail_beta : beta_out[(unit+1)%UNITS]),
        .map_beta_out(beta_out[unit]),
        .stall(stall),
        .map_read_valid(read_valid[unit]),
        .map_read_pair(read_pair[unit]),
        .map_read_segment(read_segment[unit]),
        .map_read_step(read_step[unit]),
        .map_read_ls(read_ls[unit]),
        .map_read_la(read_la[unit]),
        .map_read_lp(read_lp[unit]),
        .map_read_tag(pipe_tag[unit][LATENCY-1]),
        .map_out_valid(out_valid[unit]),
        .map_out_tag(out_tag[unit]),
        .map_out_extrinsic(out_extrinsic[unit]),
        .map_out_ls(out_ls[unit]),
        .map_out_llr(out_llr[unit]),
        .map_out_hard(out_hard[unit]),
        .map_done(done[unit]),
        .map_busy(busy[unit])
    );
  end

  // Test data
  int K, M, code, correction, scale, passes;
  logic [24:0] pass_in[PASSES_MAX*K_MAX];
  logic [17:0] pass_out[PASSES_MAX*K_MAX];
  logic [15:0] tail_words[4];
  logic [207:0] tail_expect[1];
  logic [24:0] current_in[K_MAX];
  logic [24:0] load_in[K_MAX];
  logic [17:0] load_out[K_MAX];
  int seen[K_MAX];
  int read_count[K_MAX];
  int pass_index;
  bit checking;

  int unsigned seed = 1;
  int stall_percent = 0;
  bit interpose = 1'b0;
  string vectors;

  int errors = 0;
  int compared = 0;
  int pair_reads = 0;
  int single_reads = 0;
  int pair_outputs = 0;
  int single_outputs = 0;
  longint cycle = 0;
  longint watchdog_limit = 0;
  longint unstalled = 0;

  // Window of a local step: segments and windows as the specification cuts them
  task automatic window_of(input int step, output int segment, output int start,
                          output int finish);
    int first_length;
    int segment_start;
    int segment_end;
    int width;
    if (M <= SHORT_SUBBLOCK) begin
      segment = 0;
      segment_start = 0;
      segment_end = M;
      width = SHORT_WINDOW;
    end else begin
      first_length = (M + 1) / 2;
      segment = step >= first_length;
      segment_start = segment ? first_length : 0;
      segment_end = segment ? M : first_length;
      width = WINDOW;
    end
    start = segment_start + (step - segment_start) / width * width;
    finish = start + width < segment_end ? start + width : segment_end;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!stall) unstalled <= unstalled + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $display("FAIL tb_map watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Common stall
  always @(posedge clk) begin
    if (!rst_n) stall <= 1'b0;
    else stall <= ($urandom % 100) < stall_percent;
  end

  // Behavioural input memory, tag = natural position twice. Lane 1 of a
  // single step carries random data, which the unit must ignore.
  always @(posedge clk) begin
    if (!stall) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        int position;
        int segment;
        int start;
        int finish;
        logic [LANES*25-1:0] data;
        logic [LANES*TW-1:0] tag;
        position = unit * M + int'(read_step[unit]);
        data = {LANES * 25{1'bx}};
        tag = {LANES * TW{1'bx}};
        if (read_valid[unit]) begin
          data[24:0] = current_in[position];
          tag[TW-1:0] = {position[13:0], position[13:0]};
          if (read_pair[unit] && int'(read_step[unit]) + 1 < M) begin
            data[49:25] = current_in[position+1];
            tag[2*TW-1:TW] = {14'(position + 1), 14'(position + 1)};
          end else begin
            data[49:25] = 25'($urandom);
            tag[2*TW-1:TW] = TW'({$urandom, $urandom});
          end
        end
        pipe_data[unit][0] <= data;
        pipe_tag[unit][0]  <= tag;
        for (int stage = 1; stage < LATENCY; stage++) begin
          pipe_data[unit][stage] <= pipe_data[unit][stage-1];
          pipe_tag[unit][stage]  <= pipe_tag[unit][stage-1];
        end

        // the beta array's pairs, from each window end
        if (read_valid[unit] && rst_n) begin
          if (int'(read_step[unit]) + int'(read_pair[unit]) >= M) begin
            errors++;
            $display("unit %0d read step %0d pair %0d beyond M %0d", unit, read_step[unit],
                     read_pair[unit], M);
          end else begin
            window_of(int'(read_step[unit]), segment, start, finish);
            if (read_segment[unit] != segment[0]) begin
              errors++;
              $display("unit %0d read step %0d in segment %0d", unit, read_step[unit],
                       read_segment[unit]);
            end
            if (read_pair[unit] ? (finish - int'(read_step[unit])) % 2 != 0 :
                (int'(read_step[unit]) != start || (finish - start) % 2 == 0)) begin
              errors++;
              $display("unit %0d read step %0d pair %0d breaks the pairing of window %0d to %0d",
                       unit, read_step[unit], read_pair[unit], start, finish - 1);
            end
            read_count[position]++;
            if (read_pair[unit]) begin
              read_count[position+1]++;
              pair_reads++;
            end else single_reads++;
          end
        end
      end
    end
  end

  // Result check, lane by lane
  task automatic check_lane(int unit, int lane, int expect_position);
    int position;
    logic [17:0] want;
    logic [TW-1:0] tag;
    logic [8:0] extrinsic;
    logic [7:0] llr;
    logic [7:0] ls;
    logic hard;
    tag = out_tag[unit][TW*lane+:TW];
    extrinsic = out_extrinsic[unit][9*lane+:9];
    llr = out_llr[unit][8*lane+:8];
    ls = out_ls[unit][8*lane+:8];
    hard = out_hard[unit][lane];
    position = int'(tag[13:0]);
    if (position < unit * M || position >= (unit + 1) * M || tag[27:14] != tag[13:0] ||
        (expect_position >= 0 && position != expect_position)) begin
      errors++;
      $display("unit %0d lane %0d bad tag %h", unit, lane, tag);
      return;
    end
    seen[position]++;
    if (ls != current_in[position][7:0]) begin
      errors++;
      $display("unit %0d step %0d lane %0d Ls %0d want %0d", unit, position, lane, ls,
               current_in[position][7:0]);
    end
    if (!checking) return;
    want = pass_out[pass_index*K_MAX+position];
    compared++;
    if ({hard, llr, extrinsic} !== want) begin
      errors++;
      if (errors <= 20)
        $display(
            "pass %0d step %0d lane %0d: hard %0d llr %0d ext %0d, model hard %0d llr %0d ext %0d",
            pass_index,
            position,
            lane,
            hard,
            $signed(
                llr
            ),
            $signed(
                extrinsic
            ),
            want[17],
            $signed(
                want[16:9]
            ),
            $signed(
                want[8:0]
            )
        );
    end
  endtask

  // the alpha array's pairs, from each window start
  task automatic check_output_pairing(int unit, bit pair);
    int step;
    int segment;
    int start;
    int finish;
    step = int'(out_tag[unit][13:0]) - unit * M;
    if (step < 0 || step >= M) return;
    window_of(step, segment, start, finish);
    if (pair ? ((step - start) % 2 != 0 || step + 1 >= finish) :
        (step != finish - 1 || (finish - start) % 2 == 0)) begin
      errors++;
      $display("unit %0d step %0d out_valid %b breaks the pairing of window %0d to %0d", unit,
               step, out_valid[unit], start, finish - 1);
    end
  endtask

  always @(posedge clk) begin
    if (!stall && rst_n) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        case (out_valid[unit])
          2'b01: begin
            single_outputs++;
            check_output_pairing(unit, 1'b0);
            check_lane(unit, 0, -1);
          end
          2'b11: begin
            pair_outputs++;
            check_output_pairing(unit, 1'b1);
            check_lane(unit, 0, -1);
            check_lane(unit, 1, int'(out_tag[unit][13:0]) + 1);
          end
          2'b10: begin
            errors++;
            $display("unit %0d cycle %0d: lane 1 valid without lane 0", unit, cycle);
          end
          default: ;
        endcase
      end
    end
  end

  // Control outputs known from the first cycle after reset, and the data
  // fields whenever their valid is asserted. Only a four-state simulator can
  // fail this check. The reduction XOR is X on any X or Z bit, and it stands
  // in for $isunknown, which Icarus gets wrong on array elements.
  int unknown_control = 0;
  int unknown_data = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        logic control_unknown;
        logic read_unknown;
        logic out_unknown;
        control_unknown = ^{busy[unit], done[unit], read_valid[unit], out_valid[unit]} === 1'bx;
        read_unknown = read_valid[unit] === 1'b1 &&
            ^{read_pair[unit], read_segment[unit], read_step[unit]} === 1'bx;
        out_unknown = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_valid[unit][lane] === 1'b1 &&
              ^{out_tag[unit][TW*lane+:TW], out_extrinsic[unit][9*lane+:9],
                out_ls[unit][8*lane+:8], out_llr[unit][8*lane+:8], out_hard[unit][lane]} === 1'bx)
            out_unknown = 1'b1;
        end
        if (control_unknown || read_unknown || out_unknown) begin
          errors++;
          if (control_unknown || read_unknown) unknown_control++;
          else unknown_data++;
          if (unknown_control + unknown_data <= 10)
            $display(
                "unit %0d cycle %0d unknown output: busy %b done %b read %b %b %b %h out %b %h %h",
                unit,
                cycle,
                busy[unit],
                done[unit],
                read_valid[unit],
                read_pair[unit],
                read_segment[unit],
                read_step[unit],
                out_valid[unit],
                out_tag[unit],
                {
                  out_hard[unit], out_llr[unit], out_extrinsic[unit]
                }
            );
        end
      end
      if (tail_valid !== 1'b0 && tail_valid !== 1'b1) begin
        errors++;
        unknown_control++;
        $display("cycle %0d tail_valid unknown", cycle);
      end
    end
  end

  task automatic wait_unstalled();
    do @(negedge clk); while (stall);
  endtask

  // Half-iteration length without P: W n0 + 2 ceil(L0 / 2). A slot of an odd
  // W (M below 64) is taken as 2 ceil(W / 2) cycles, one pair every two.
  function automatic int schedule_cycles();
    int first_length;
    int width;
    int windows;
    int last;
    if (M <= SHORT_SUBBLOCK) begin
      first_length = M;
      width = M < SHORT_WINDOW ? M : SHORT_WINDOW;
    end else begin
      first_length = (M + 1) / 2;
      width = WINDOW;
    end
    windows = (first_length + width - 1) / width;
    last = first_length - (windows - 1) * width;
    return 2 * ((width + 1) / 2) * windows + 2 * ((last + 1) / 2);
  endfunction

  task automatic run_pass(bit decoder, bit first, int index, bit check);
    longint begin_count;
    longint length_count;
    int missing;
    int unread;
    for (int t = 0; t < K; t++) begin
      seen[t] = 0;
      read_count[t] = 0;
    end
    pass_index = index;
    checking   = check;
    wait_unstalled();
    map_decoder = decoder;
    map_first_pass = first;
    map_start = 1'b1;
    begin_count = unstalled;
    @(negedge clk);
    map_start = 1'b0;
    wait (busy[0] === 1'b1);
    while (!(done[0] === 1'b1 && !stall)) @(negedge clk);
    length_count = unstalled - begin_count;
    @(negedge clk);
    for (int unit = 1; unit < UNITS; unit++) begin
      if (busy[unit] !== 1'b0) begin
        errors++;
        $display("unit %0d still busy after unit 0 is done", unit);
      end
    end
    missing = 0;
    unread = 0;
    for (int t = 0; t < K; t++) begin
      if (seen[t] != 1) missing++;
      if (read_count[t] != 1) unread++;
    end
    if (missing != 0) begin
      errors++;
      $display("pass %0d: %0d steps not output exactly once", index, missing);
    end
    if (unread != 0) begin
      errors++;
      $display("pass %0d: %0d steps not read exactly once", index, unread);
    end
    $display("pass %0d decoder %0d first %0d: %0d unstalled cycles, P = %0d", index, decoder,
             first, length_count, length_count - schedule_cycles());
  endtask

  initial begin
    int fd;
    string path;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("FAIL tb_map needs +vectors=DIR");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall_percent));
    interpose = $test$plusargs("interpose");
    void'($urandom(seed));

    fd = $fopen({vectors, "/config.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_map cannot open %s/config.txt", vectors);
      $finish;
    end
    if ($fscanf(fd, "%d %d %d %d %d", K, code, correction, scale, passes) != 5) begin
      $display("FAIL tb_map bad config.txt");
      $finish;
    end
    $fclose(fd);
    if (passes > PASSES_MAX || K > K_MAX || K % 8 != 0) begin
      $display("FAIL tb_map unsupported config");
      $finish;
    end
    M = K / 8;
    $readmemh({vectors, "/tail.hex"}, tail_words);
    $readmemh({vectors, "/tail_beta.hex"}, tail_expect);
    for (int p = 0; p < passes; p++) begin
      $readmemh($sformatf("%s/pass%0d_in.hex", vectors, p), load_in, 0, K - 1);
      $readmemh($sformatf("%s/pass%0d_out.hex", vectors, p), load_out, 0, K - 1);
      for (int t = 0; t < K; t++) begin
        pass_in[p*K_MAX+t]  = load_in[t];
        pass_out[p*K_MAX+t] = load_out[t];
      end
    end
    watchdog_limit = longint'(passes * (interpose ? 2 : 1) + 1) * (8 * M + 1000) * 100 /
        (100 - (stall_percent > 90 ? 90 : stall_percent));
    $display("tb_map K %0d code %0d correction %0d scale %0d passes %0d stall %0d%% seed %0d", K,
             code, correction, scale, passes, stall_percent, seed);

    map_code = code[0];
    map_correction = correction[1:0];
    map_scale = scale[4:0];
    map_length = M[10:0];
    for (int j = 0; j < 4; j++) begin
      tail_ls[8*j+:8] = tail_words[j][7:0];
      tail_lp[8*j+:8] = tail_words[j][15:8];
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Tail vector
    tail_start = 1'b1;
    @(negedge clk);
    tail_start = 1'b0;
    wait (tail_valid === 1'b1);
    @(negedge clk);
    for (int state = 0; state < 16; state++) begin
      if (tail_beta[13*state+:13] !== tail_expect[0][13*state+:13]) begin
        errors++;
        $display("tail state %0d: %0d, model %0d", state, tail_beta[13*state+:13],
                 tail_expect[0][13*state+:13]);
      end
    end

    // Half-iterations of decoder 1, optionally with an unchecked decoder 2 pass in between
    for (int p = 0; p < passes; p++) begin
      if (interpose && p > 0) begin
        for (int t = 0; t < K; t++) current_in[t] = 25'($urandom);
        run_pass(1'b1, p == 1, p, 1'b0);
      end
      for (int t = 0; t < K; t++) current_in[t] = pass_in[p*K_MAX+t];
      run_pass(1'b0, p == 0, p, 1'b1);
    end

    $display("reads: %0d pairs, %0d single; outputs: %0d pairs, %0d single", pair_reads,
             single_reads, pair_outputs, single_outputs);
    if (errors == 0 && compared == K * passes)
      $display(
          "PASS tb_map K %0d code %0d correction %0d: %0d steps compared in %0d cycles",
          K,
          code,
          correction,
          compared,
          cycle
      );
    else
      $display(
          "FAIL tb_map %0d errors (%0d unknown control, %0d unknown data), %0d of %0d steps compared in %0d cycles",
          errors,
          unknown_control,
          unknown_data,
          compared,
          K * passes,
          cycle
      );
    $finish;
  end

endmodule
