// Request tags of one tf_dma engine, carried beside the engine's own storage
module tf_dma_window_engine #(
    parameter FOLLOW_BURSTS = 1
) (
    input clk,
    input rst_n,

    // queue regions
    input [319:0] window_base,
    input [319:0] window_limit,
    input [319:0] harq_base,
    input [319:0] harq_limit,

    // client ports
    input [ 1:0] req_take,
    input [ 5:0] req_queue,
    input [ 1:0] req_region,
    input [79:0] req_addr,
    input [23:0] req_beats,

    // request FIFOs
    input [  1:0] request_write_pointer,
    input [  1:0] request_read_pointer,
    input [  3:0] request_count,
    input [  1:0] request_full,
    input [  1:0] request_valid,
    input [101:0] request_entry_0,
    input [101:0] request_entry_1,

    // check pipeline
    input [ 1:0] check_take,
    input        s1_valid,
    input [ 3:0] s1_client,
    input [ 2:0] s1_queue,
    input        s1_region,
    input [34:0] s1_addr,
    input [11:0] s1_beats,
    input        s2_valid,
    input [ 3:0] s2_client,
    input [ 2:0] s2_queue,
    input [34:0] s2_addr,
    input [11:0] s2_beats,
    input [39:0] s2_base,
    input [34:0] s2_limit,
    input [35:0] s2_end,
    input        result_valid,
    input [ 3:0] result_client,
    input        result_ok,
    input [ 2:0] result_queue,
    input [34:0] result_addr,
    input [11:0] result_beats,

    // checked FIFOs
    input [ 1:0] checked_push,
    input [ 1:0] checked_write_pointer,
    input [ 1:0] checked_read_pointer,
    input [ 3:0] checked_count,
    input [ 1:0] checked_full,
    input [ 1:0] checked_valid,
    input [99:0] checked_entry_0,
    input [99:0] checked_entry_1,

    // splits
    input [ 1:0] split_load,
    input [ 1:0] split_more,
    input [ 1:0] split_source_valid,
    input [69:0] split_addr,
    input [23:0] split_remaining,
    input [ 5:0] split_queue,
    input [ 1:0] burst_valid,
    input [69:0] burst_addr,
    input [ 9:0] burst_length,
    input [ 5:0] burst_queue,

    // address FIFO and channel
    input        address_push,
    input [ 3:0] grant_client,
    input        address_write_pointer,
    input        address_read_pointer,
    input [ 1:0] address_count,
    input        address_full,
    input        address_valid,
    input [45:0] address_entry_0,
    input [45:0] address_entry_1,
    input        ax_valid,
    input [39:0] ax_addr,
    input [ 7:0] ax_len,
    input [ 2:0] ax_user
);

  localparam CLIENTS = 2;

  // region lookup
  function [39:0] region_base(input [2:0] queue, input kind);
    region_base = kind ? harq_base[40*queue+:40] : window_base[40*queue+:40];
  endfunction

  function [39:0] region_limit(input [2:0] queue, input kind);
    region_limit = kind ? harq_limit[40*queue+:40] : window_limit[40*queue+:40];
  endfunction

  function [34:0] limit_beats(input [2:0] queue, input kind);
    limit_beats = kind ? harq_limit[40*queue+5+:35] : window_limit[40*queue+5+:35];
  endfunction

  // The rule in bytes is base <= addr and addr + 32 beats <= limit. For an
  // aligned address the second half holds exactly when the end beat is at
  // most limit / 32, rounded down, which keeps the solver on 36-bit sums.
  function in_region(input [2:0] queue, input kind, input [34:0] addr, input [11:0] beats);
    in_region = (beats != 12'd0) && (region_base(queue, kind) <= {addr, 5'd0}) &&
        ({1'b0, addr} + {24'd0, beats} <= {1'b0, limit_beats(queue, kind)});
  endfunction

  function page_ok(input [34:0] addr, input [4:0] beats);
    page_ok = (beats != 5'd0) && (beats <= 5'd16) && ({1'b0, addr[6:0]} + {3'd0, beats} <= 8'd128);
  endfunction

  // two-entry FIFO bookkeeping
  function fifo_sane(input write_pointer, input read_pointer, input [1:0] count, input full,
                     input valid);
    fifo_sane = (count <= 2'd2) && (valid == (count != 2'd0)) && (full == (count == 2'd2)) &&
        (write_pointer == (read_pointer ^ (count == 2'd1)));
  endfunction

  function held(input index, input read_pointer, input [1:0] count);
    held = (count == 2'd2) || (count == 2'd1 && read_pointer == index);
  endfunction

  // request FIFOs, whole requests {queue, region, beat address, beats}
  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_request
      wire [50:0] port_request = {
        req_queue[3*client+:3],
        req_region[client],
        req_addr[40*client+5+:35],
        req_beats[12*client+:12]
      };
      wire [50:0] entry_0 = request_entry_0[51*client+:51];
      wire [50:0] entry_1 = request_entry_1[51*client+:51];
      wire read_pointer = request_read_pointer[client];
      wire [1:0] count = request_count[2*client+:2];
      reg [50:0] tag_0;
      reg [50:0] tag_1;
      wire [50:0] head = read_pointer ? tag_1 : tag_0;

      always @(posedge clk) begin
        if (req_take[client] && !request_write_pointer[client]) tag_0 <= port_request;
        if (req_take[client] && request_write_pointer[client]) tag_1 <= port_request;
      end

      always @(*) begin
        if (rst_n) begin
          a_request_fifo :
          assert (fifo_sane(
              request_write_pointer[client],
              read_pointer,
              count,
              request_full[client],
              request_valid[client]
          ));
          a_request_entry_0 : assert (!held(1'b0, read_pointer, count) || entry_0 == tag_0);
          a_request_entry_1 : assert (!held(1'b1, read_pointer, count) || entry_1 == tag_1);
        end
      end
    end
  endgenerate

  // check pipeline
  wire        pick_client = check_take[1];
  wire [50:0] pick_request = pick_client ? g_request[1].head : g_request[0].head;

  reg         tag_s1_valid;
  reg         tag_s1_client;
  reg  [50:0] tag_s1;
  reg         tag_s2_valid;
  reg         tag_s2_client;
  reg  [50:0] tag_s2;
  reg         tag_s3_valid;
  reg         tag_s3_client;
  reg  [50:0] tag_s3;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_s1_valid <= 1'b0;
      tag_s2_valid <= 1'b0;
      tag_s3_valid <= 1'b0;
    end else begin
      tag_s1_valid <= |check_take;
      tag_s2_valid <= tag_s1_valid;
      tag_s3_valid <= tag_s2_valid;
    end
    tag_s1_client <= pick_client;
    tag_s1 <= pick_request;
    tag_s2_client <= tag_s1_client;
    tag_s2 <= tag_s1;
    tag_s3_client <= tag_s2_client;
    tag_s3 <= tag_s2;
  end

  wire [ 2:0] s2_tag_queue = tag_s2[50:48];
  wire        s2_tag_kind = tag_s2[47];
  wire [ 2:0] s3_queue = tag_s3[50:48];
  wire        s3_kind = tag_s3[47];
  wire [34:0] s3_addr = tag_s3[46:12];
  wire [11:0] s3_beats = tag_s3[11:0];

  always @(*) begin
    if (rst_n) begin
      a_pick_onehot : assert (check_take != 2'b11);
      a_stage_1 : assert (s1_valid == tag_s1_valid);
      a_stage_2 : assert (s2_valid == tag_s2_valid);
      a_stage_3 : assert (result_valid == tag_s3_valid);
      if (tag_s1_valid) begin
        a_stage_1_request :
        assert (s1_client == {3'd0, tag_s1_client} &&
            {s1_queue, s1_region, s1_addr, s1_beats} == tag_s1);
      end
      if (tag_s2_valid) begin
        a_stage_2_request :
        assert (s2_client == {3'd0, tag_s2_client} && {s2_queue, s2_addr, s2_beats} ==
            {tag_s2[50:48], tag_s2[46:0]});
        a_stage_2_base : assert (s2_base == region_base(s2_tag_queue, s2_tag_kind));
        a_stage_2_limit : assert (s2_limit == limit_beats(s2_tag_queue, s2_tag_kind));
        a_stage_2_end : assert (s2_end == {1'b0, tag_s2[46:12]} + {24'd0, tag_s2[11:0]});
      end
      // the verdict is exactly the region rule
      if (tag_s3_valid) begin
        a_result_request :
        assert (result_client == {3'd0, tag_s3_client} &&
            {result_queue, result_addr, result_beats} == {s3_queue, s3_addr, s3_beats});
        a_result_verdict : assert (result_ok == in_region(s3_queue, s3_kind, s3_addr, s3_beats));
      end
    end
  end

  // From the check on, a request is followed as a record {queue, region,
  // first beat, beats, base, limit in beats}, with its region looked up once
  // when it is checked. The rule is then a compare of the record's own fields.
  localparam RECORD_WIDTH = 3 + 1 + 35 + 12 + 40 + 35;

  function [RECORD_WIDTH-1:0] record(input [2:0] queue, input kind, input [34:0] addr,
                                     input [11:0] beats);
    record = {queue, kind, addr, beats, region_base(queue, kind), limit_beats(queue, kind)};
  endfunction

  function [2:0] record_queue(input [RECORD_WIDTH-1:0] entry);
    record_queue = entry[RECORD_WIDTH-1-:3];
  endfunction

  function [34:0] record_first(input [RECORD_WIDTH-1:0] entry);
    record_first = entry[121:87];
  endfunction

  function [35:0] record_end(input [RECORD_WIDTH-1:0] entry);
    record_end = {1'b0, entry[121:87]} + {24'd0, entry[86:75]};
  endfunction

  // the region rule on the record's own base and limit
  function record_allowed(input [RECORD_WIDTH-1:0] entry);
    record_allowed = (entry[86:75] != 12'd0) && (entry[74:35] <= {entry[121:87], 5'd0}) &&
        (record_end(entry) <= {1'b0, entry[34:0]});
  endfunction

  // beats [addr, addr + beats) lie inside the record's request
  function record_covers(input [RECORD_WIDTH-1:0] entry, input [34:0] addr, input [11:0] beats);
    record_covers = (addr >= record_first(entry)) &&
        ({1'b0, addr} + {24'd0, beats} <= record_end(entry));
  endfunction

  wire [RECORD_WIDTH-1:0] result_record = record(s3_queue, s3_kind, s3_addr, s3_beats);

  // checked FIFOs and splits
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_checked
      wire [49:0] entry_0 = checked_entry_0[50*client+:50];
      wire [49:0] entry_1 = checked_entry_1[50*client+:50];
      wire read_pointer = checked_read_pointer[client];
      wire [1:0] count = checked_count[2*client+:2];
      reg [RECORD_WIDTH-1:0] record_0;
      reg [RECORD_WIDTH-1:0] record_1;
      reg [RECORD_WIDTH-1:0] tail_record;
      reg [RECORD_WIDTH-1:0] burst_record;
      wire [RECORD_WIDTH-1:0] head_record = read_pointer ? record_1 : record_0;
      wire [RECORD_WIDTH-1:0] source_record = split_more[client] ? tail_record : head_record;
      wire [2:0] tail_queue = split_queue[3*client+:3];
      wire [34:0] tail_addr = split_addr[35*client+:35];
      wire [11:0] tail_beats = split_remaining[12*client+:12];
      wire [2:0] cut_queue = burst_queue[3*client+:3];
      wire [34:0] cut_addr = burst_addr[35*client+:35];
      wire [4:0] cut_beats = burst_length[5*client+:5];

      always @(posedge clk) begin
        if (checked_push[client] && !checked_write_pointer[client]) record_0 <= result_record;
        if (checked_push[client] && checked_write_pointer[client]) record_1 <= result_record;
        if (split_load[client] && split_source_valid[client]) begin
          tail_record  <= source_record;
          burst_record <= source_record;
        end
      end

      always @(*) begin
        if (rst_n && FOLLOW_BURSTS) begin
          a_checked_fifo :
          assert (fifo_sane(
              checked_write_pointer[client],
              read_pointer,
              count,
              checked_full[client],
              checked_valid[client]
          ));
          a_checked_entry_0 :
          assert (!held(
              1'b0, read_pointer, count
          ) || (record_allowed(
              record_0
          ) && entry_0 == {record_queue(
              record_0
          ), record_0[121:75]}));
          a_checked_entry_1 :
          assert (!held(
              1'b1, read_pointer, count
          ) || (record_allowed(
              record_1
          ) && entry_1 == {record_queue(
              record_1
          ), record_1[121:75]}));
          a_split_tail :
          assert (tail_beats == 12'd0 || (record_allowed(
              tail_record
          ) && tail_queue == record_queue(
              tail_record
          ) && tail_addr >= record_first(
              tail_record
          ) && {1'b0, tail_addr} + {24'd0, tail_beats} == record_end(
              tail_record
          )));
          a_split_burst :
          assert (!burst_valid[client] || (record_allowed(
              burst_record
          ) && cut_queue == record_queue(
              burst_record
          ) && record_covers(
              burst_record, cut_addr, {7'd0, cut_beats}
          ) && page_ok(
              cut_addr, cut_beats
          )));
        end
      end
    end
  endgenerate

  // address FIFO, entries {client, beat address, length - 1, queue}
  reg [RECORD_WIDTH-1:0] address_record_0;
  reg [RECORD_WIDTH-1:0] address_record_1;
  wire [RECORD_WIDTH-1:0] granted_record = grant_client[0] ? g_checked[1].burst_record :
      g_checked[0].burst_record;
  wire [RECORD_WIDTH-1:0] ax_record = address_read_pointer ? address_record_1 : address_record_0;
  wire [4:0] ax_beats = {1'b0, ax_len[3:0]} + 5'd1;
  wire [35:0] ax_end = {1'b0, ax_addr[39:5]} + {31'd0, ax_beats};

  function address_entry_ok(input [45:0] entry, input [RECORD_WIDTH-1:0] entry_record);
    address_entry_ok = entry[45:42] < CLIENTS && entry[2:0] == record_queue(entry_record) &&
        record_allowed(entry_record) &&
        record_covers(entry_record, entry[41:7], {8'd0, entry[6:3]} + 12'd1) &&
        page_ok(entry[41:7], {1'b0, entry[6:3]} + 5'd1);
  endfunction

  always @(posedge clk) begin
    if (address_push && !address_write_pointer) address_record_0 <= granted_record;
    if (address_push && address_write_pointer) address_record_1 <= granted_record;
  end

  always @(*) begin
    if (rst_n && FOLLOW_BURSTS) begin
      a_address_fifo :
      assert (fifo_sane(
          address_write_pointer, address_read_pointer, address_count, address_full, address_valid
      ));
      a_address_entry_0 :
      assert (!held(
          1'b0, address_read_pointer, address_count
      ) || address_entry_ok(
          address_entry_0, address_record_0
      ));
      a_address_entry_1 :
      assert (!held(
          1'b1, address_read_pointer, address_count
      ) || address_entry_ok(
          address_entry_1, address_record_1
      ));
      // Every burst on the bus carries its request's queue and lies inside
      // that queue's window or HARQ partition, as the request named it.
      a_burst_inside :
      assert (!ax_valid || (ax_user == record_queue(
          ax_record
      ) && ax_addr[4:0] == 5'd0 && ax_len[7:4] == 4'd0 && ax_record[74:35] <= ax_addr &&
          ax_end <= {1'b0, ax_record[34:0]} && page_ok(
          ax_addr[39:5], ax_beats
      )));
    end
  end

  // requests that end exactly at the limit, one byte past it and one beat
  // past it, and a burst that ends exactly at the limit
  wire [40:0] s3_end = {1'b0, s3_addr, 5'd0} + {24'd0, s3_beats, 5'd0};
  wire [40:0] s3_limit = {1'b0, region_limit(s3_queue, s3_kind)};

  always @(posedge clk) begin
    if (rst_n) begin
      c_end_at_limit : cover (tag_s3_valid && result_ok && s3_end == s3_limit);
      c_byte_past_limit :
      cover (tag_s3_valid && !result_ok && s3_end == s3_limit + 41'd1 && region_base(
          s3_queue, s3_kind
      ) <= {s3_addr, 5'd0});
      c_beat_past_limit :
      cover (tag_s3_valid && !result_ok && s3_end == s3_limit + 41'd32 && region_base(
          s3_queue, s3_kind
      ) <= {s3_addr, 5'd0});
      c_burst_at_limit :
      cover (ax_valid && {ax_end, 5'd0} == {1'b0, region_limit(
          ax_user, ax_record[RECORD_WIDTH-4]
      )});
    end
  end

endmodule
