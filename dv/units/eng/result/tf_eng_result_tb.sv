// tf_eng_result against a bit-array model of its two copies

module tf_eng_result_tb;

  localparam BANKS = 8;
  localparam LANES = 2 * BANKS;
  localparam K_MAX = 8960;
  localparam M_MAX = 1120;
  localparam WATCHDOG_CYCLES = 20000000;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  always #5 clk = ~clk;

  reg          result_copy;
  reg          result_clear;
  reg  [ 10:0] result_length;
  reg  [ 15:0] result_valid;
  reg  [175:0] result_address;
  reg  [ 15:0] result_hard;
  reg  [127:0] result_llr;
  wire         result_idle;
  wire         result_changed;
  reg          crc_read;
  reg          crc_copy;
  reg  [  9:0] crc_chunk;
  wire [ 15:0] crc_data;
  reg          read_copy;
  reg          read_enable;
  reg  [  7:0] read_hard_address;
  wire [ 63:0] read_hard_data;
  reg  [  9:0] read_llr_address;
  wire [127:0] read_llr_data;

  tf_eng_result u_result (
      .clk              (clk),
      .rst_n            (rst_n),
      .result_copy      (result_copy),
      .result_clear     (result_clear),
      .result_length    (result_length),
      .result_valid     (result_valid),
      .result_address   (result_address),
      .result_hard      (result_hard),
      .result_llr       (result_llr),
      .result_idle      (result_idle),
      .result_changed   (result_changed),
      .crc_read         (crc_read),
      .crc_copy         (crc_copy),
      .crc_chunk        (crc_chunk),
      .crc_data         (crc_data),
      .read_copy        (read_copy),
      .read_enable      (read_enable),
      .read_hard_address(read_hard_address),
      .read_hard_data   (read_hard_data),
      .read_llr_address (read_llr_address),
      .read_llr_data    (read_llr_data)
  );

  // model of both copies, by natural position and by bank address
  bit model_hard[2][K_MAX];
  bit model_known[2][K_MAX];
  bit [7:0] model_llr[2][BANKS][M_MAX];
  bit model_llr_known[2][BANKS][M_MAX];
  int model_m[2];
  bit expect_changed;
  bit changed_checkable;

  // the writes of one phase, per lane
  int lane_address[LANES][$];

  // requests sampled at the last edge, whose data is out now
  bit pending_crc;
  bit pending_crc_copy;
  int pending_crc_chunk;
  bit pending_read;
  bit pending_read_copy;
  int pending_read_word;
  int pending_read_llr;
  bit [3:0] write_history;

  int errors = 0;
  int cycles = 0;
  int writes = 0;
  int crc_checks = 0;
  int hard_checks = 0;
  int llr_checks = 0;
  int two_write_cycles = 0;
  int changed_set_checks = 0;
  int changed_clear_checks = 0;

  task automatic fail(input string message);
    errors = errors + 1;
    if (errors <= 20) $display("FAIL tf_eng_result %s at %0t", message, $time);
  endtask

  // Read data of the requests of the last cycle. Bits that no write of the
  // current job has reached are unknown and left out of the compare.
  // Expected natural bits from first on, and the mask of the known ones.
  // Bits at K and above read as 0.
  task automatic expected_bits(input int copy, input int first, input int count,
                               output bit [63:0] expected, output bit [63:0] care);
    int position;
    expected = '0;
    care = '0;
    for (int bit_index = 0; bit_index < count; bit_index++) begin
      position = first + bit_index;
      if (position >= 8 * model_m[copy]) begin
        care[bit_index] = 1'b1;
      end else if (model_known[copy][position]) begin
        care[bit_index] = 1'b1;
        expected[bit_index] = model_hard[copy][position];
      end
    end
  endtask

  task automatic check_reads();
    bit [63:0] crc_expected;
    bit [63:0] crc_care;
    bit [63:0] word_expected;
    bit [63:0] word_care;
    if (pending_crc) begin
      expected_bits(pending_crc_copy, 16 * pending_crc_chunk, 16, crc_expected, crc_care);
      if (((crc_data ^ crc_expected[15:0]) & crc_care[15:0]) !== 16'd0) begin
        fail($sformatf(
             "copy %0d chunk %0d read %h, expected %h under mask %h",
             pending_crc_copy,
             pending_crc_chunk,
             crc_data,
             crc_expected[15:0],
             crc_care[15:0]
             ));
      end
      crc_checks = crc_checks + 1;
    end
    if (pending_read) begin
      expected_bits(pending_read_copy, 64 * pending_read_word, 64, word_expected, word_care);
      if (((read_hard_data ^ word_expected) & word_care) !== 64'd0) begin
        fail($sformatf(
             "copy %0d word %0d read %h, expected %h under mask %h",
             pending_read_copy,
             pending_read_word,
             read_hard_data,
             word_expected,
             word_care
             ));
      end
      hard_checks = hard_checks + 1;
      // a pair read gives steps 2p (low half) and 2p + 1 (high half)
      for (int half = 0; half < 2; half++) begin
        int step = 2 * pending_read_llr + half;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (step < M_MAX && model_llr_known[pending_read_copy][bank][step]) begin
            if (read_llr_data[64*half+8*bank+:8] !== model_llr[pending_read_copy][bank][step])
            begin
              fail($sformatf(
                   "copy %0d bank %0d LLR %0d read %h, expected %h",
                   pending_read_copy,
                   bank,
                   step,
                   read_llr_data[64*half+8*bank+:8],
                   model_llr[pending_read_copy][bank][step]
                   ));
            end
            llr_checks = llr_checks + 1;
          end
        end
      end
    end
  endtask

  // One cycle: check the reads of the last cycle, then drive this one
  task automatic next_cycle();
    @(posedge clk);
    #1;
    cycles = cycles + 1;
    pending_crc = crc_read;
    pending_crc_copy = crc_copy;
    pending_crc_chunk = int'(crc_chunk);
    pending_read = read_enable;
    pending_read_copy = read_copy;
    pending_read_word = int'(read_hard_address);
    pending_read_llr = int'(read_llr_address);
    check_reads();
    result_clear = 1'b0;
    result_valid = '0;
    crc_read = 1'b0;
    read_enable = 1'b0;
  endtask

  // result_idle follows the writes of this cycle and the three before
  task automatic check_idle();
    bit expected;
    #1;
    write_history = {write_history[2:0], |result_valid};
    expected = (write_history == 4'd0);
    if (result_idle !== expected) begin
      fail($sformatf("result_idle %b, expected %b", result_idle, expected));
    end
  endtask

  // random natural read requests of one copy
  task automatic drive_crc(input bit copy);
    int chunks = (8 * model_m[copy] + 15) / 16;
    crc_read  = 1'b1;
    crc_copy  = copy;
    crc_chunk = 10'($urandom_range(chunks - 1));
  endtask

  task automatic drive_out(input bit copy);
    int words = (8 * model_m[copy] + 63) / 64;
    read_enable = 1'b1;
    read_copy = copy;
    read_hard_address = 8'($urandom_range(words + 1));
    read_llr_address = 10'($urandom_range((model_m[copy] - 1) / 2));
  endtask

  // One half-iteration on copy. Mode 0 writes every address in ascending
  // order, two streams per bank, mode 1 every address in a random order, and
  // mode 2 random addresses inside a sliding 16-step window, some twice.
  // flip is the chance in 1,000 that a known bit changes, or -1 for exactly
  // one changed bit, in a random write of a random lane. reader is 0 for no
  // read of the other copy during the writes, 1 for CRC reads, 2 for tf_out.
  task automatic run_phase(input bit copy, input int m, input int mode, input int flip,
                           input int rate, input int reader);
    int addresses[$];
    int window;
    int position;
    int address;
    int lane;
    int left;
    int settle;
    int flip_lane;
    int flip_write;
    bit hard;
    bit [7:0] llr;

    // clear
    result_copy   = copy;
    result_length = 11'(m);
    result_clear  = 1'b1;
    if (model_m[copy] != m) begin
      for (int index = 0; index < K_MAX; index++) model_known[copy][index] = 1'b0;
      model_m[copy] = m;
    end
    check_idle();
    next_cycle();
    expect_changed = 1'b0;
    changed_checkable = 1'b1;

    // write lists
    for (int bank = 0; bank < BANKS; bank++) begin
      lane_address[2*bank].delete();
      lane_address[2*bank+1].delete();
      addresses.delete();
      if (mode == 2) begin
        window = 0;
        for (int index = 0; index < m + m / 2; index++) begin
          address = window + $urandom_range(15);
          if (address < m) addresses.push_back(address);
          if ($urandom_range(3) == 0) window = (window + 2) % m;
        end
      end else begin
        for (int index = 0; index < m; index++) addresses.push_back(index);
        if (mode == 1) addresses.shuffle();
      end
      foreach (addresses[index])
      lane_address[2*bank+addresses[index]%2].push_back(addresses[index]);
    end
    flip_lane = $urandom_range(LANES - 1);
    while (lane_address[flip_lane].size() == 0) flip_lane = $urandom_range(LANES - 1);
    flip_write = $urandom_range(lane_address[flip_lane].size() - 1);

    // writes, with reads of the other copy beside them
    left = 1;
    while (left > 0) begin
      left = 0;
      for (lane = 0; lane < LANES; lane++) begin
        if (lane_address[lane].size() != 0 && $urandom_range(99) < rate) begin
          address  = lane_address[lane].pop_front();
          position = (lane / 2) * m + address;
          if (!model_known[copy][position]) begin
            hard = 1'($urandom);
            changed_checkable = 1'b0;
          end else if ((flip < 0) ? (lane == flip_lane && lane_address[lane].size() == flip_write) :
                       ($urandom_range(
                  999
              ) < flip)) begin
            hard = !model_hard[copy][position];
            expect_changed = 1'b1;
          end else begin
            hard = model_hard[copy][position];
          end
          llr = 8'($urandom);
          model_hard[copy][position] = hard;
          model_known[copy][position] = 1'b1;
          model_llr[copy][lane/2][address] = llr;
          model_llr_known[copy][lane/2][address] = 1'b1;
          result_valid[lane] = 1'b1;
          result_address[11*lane+:11] = 11'(address);
          result_hard[lane] = hard;
          result_llr[8*lane+:8] = llr;
          writes = writes + 1;
        end else begin
          result_address[11*lane+:11] = 11'($urandom);
          result_hard[lane] = 1'($urandom);
          result_llr[8*lane+:8] = 8'($urandom);
        end
        left = left + lane_address[lane].size();
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (result_valid[2*bank] && result_valid[2*bank+1]) begin
          two_write_cycles = two_write_cycles + 1;
        end
      end
      if (reader == 1 && $urandom_range(1) == 1) drive_crc(!copy);
      if (reader == 2 && $urandom_range(1) == 1) drive_out(!copy);
      check_idle();
      next_cycle();
    end

    // drain, then the stability flag
    settle = 0;
    while (!result_idle) begin
      check_idle();
      next_cycle();
      settle = settle + 1;
      if (settle > 8) begin
        fail("result_idle stays low after the writes");
        break;
      end
    end
    if (changed_checkable) begin
      if (result_changed !== expect_changed) begin
        fail($sformatf("result_changed %b, expected %b", result_changed, expect_changed));
      end
      if (expect_changed) changed_set_checks = changed_set_checks + 1;
      else changed_clear_checks = changed_clear_checks + 1;
    end
  endtask

  // Every CRC chunk of one copy beside every tf_out word and LLR address of
  // the other, in the same cycles
  task automatic sweep(input bit crc_side);
    int chunks = (8 * model_m[crc_side] + 15) / 16;
    int words = (8 * model_m[!crc_side] + 63) / 64;
    int reads = chunks;
    if (words + 2 > reads) reads = words + 2;
    if (model_m[!crc_side] > reads) reads = model_m[!crc_side];
    for (int index = 0; index < reads; index++) begin
      if (index < chunks) begin
        crc_read  = 1'b1;
        crc_copy  = crc_side;
        crc_chunk = 10'(index);
      end
      read_enable = 1'b1;
      read_copy = !crc_side;
      read_hard_address = 8'(index % (words + 2));
      read_llr_address = 10'(index % ((model_m[!crc_side] + 1) / 2));
      check_idle();
      next_cycle();
    end
  endtask

  // sub-block lengths: short, odd, the two-segment edge and the largest
  int lengths[] = '{5, 7, 63, 64, 100, 125, 127, 128, 129, 131, 314, 500, 768, 1115, 1117, 1120};

  initial begin
    int seed;
    int jobs;
    int m;
    bit copy;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    void'($urandom(seed));
    result_copy = 1'b0;
    result_clear = 1'b0;
    result_length = 11'd0;
    result_valid = '0;
    result_address = '0;
    result_hard = '0;
    result_llr = '0;
    crc_read = 1'b0;
    crc_copy = 1'b0;
    crc_chunk = 10'd0;
    read_copy = 1'b0;
    read_enable = 1'b0;
    read_hard_address = 8'd0;
    read_llr_address = 10'd0;
    pending_crc = 1'b0;
    pending_read = 1'b0;
    write_history = 4'd0;
    model_m[0] = 0;
    model_m[1] = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int job = 0; job < jobs; job++) begin
      m = (job < lengths.size()) ? lengths[job] : lengths[$urandom_range(lengths.size()-1)];
      copy = 1'($urandom);

      // The first writes of a job reach bits of unknown value in both copies.
      // The other copy still holds the last job, read beside the writes.
      run_phase(copy, m, $urandom_range(1), 0, 100, (job == 0) ? 0 : 1 + $urandom_range(1));
      run_phase(!copy, m, $urandom_range(1), 0, 50 + $urandom_range(50), 0);
      sweep(copy);
      sweep(!copy);
      for (int half = 0; half < 6; half++) begin
        copy = !copy;
        run_phase(copy, m, $urandom_range(2),
                  (half % 3 == 0) ? 0 : (half % 3 == 1) ? -1 : 1 + $urandom_range(20),
                  (half % 2 == 0) ? 100 : 30 + $urandom_range(70), 1 + $urandom_range(1));
        sweep(copy);
        sweep(!copy);
      end
    end

    $display("tf_eng_result: %0d cycles, %0d writes, %0d cycles with two writes to a bank", cycles,
             writes, two_write_cycles);
    $display(
        "tf_eng_result: %0d CRC, %0d word and %0d LLR reads checked, changed %0d set %0d clear",
        crc_checks, hard_checks, llr_checks, changed_set_checks, changed_clear_checks);
    if (two_write_cycles < 1000 || crc_checks < 1000 || hard_checks < 1000 || llr_checks < 1000 ||
        changed_set_checks < 10 || changed_clear_checks < 10) begin
      fail("too few checks");
    end
    if (errors == 0) $display("PASS tf_eng_result");
    else $display("FAIL tf_eng_result with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tf_eng_result watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
