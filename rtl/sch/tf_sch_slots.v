// Slot and unit tracking of tf_sch. Resources are numbered with the engine
// slots first (slot s of engine e is 2e + s), then the encoder and the demap
// job unit. A decision claims its resource until the resource reports busy.
// Per slot we keep what a preemption needs, and per engine the estimated
// cycles left of its running job, which picks the engine to preempt.
module tf_sch_slots #(
    parameter ENGINES = 4,
    parameter CHARGE_WIDTH = 19
) (
    input clk,
    input rst_n,

    input [2*ENGINES-1:0] eng_slot_busy,
    input [2*ENGINES-1:0] eng_slot_started,
    input                 enc_unit_busy,
    input                 dmp_unit_busy,

    // decision, fire and drop
    input       decide_valid,
    input [3:0] decide_resource,
    input       fire_take,
    input       fire_drop,
    input [3:0] fire_resource,
    input       fire_latency,
    input [2:0] fire_queue,

    // charge of the fired job
    input                    charge_valid,
    input [             3:0] charge_resource,
    input [CHARGE_WIDTH-1:0] charge_amount,

    // accepted preemption
    input       preempt_take,
    input [2:0] preempt_slot,

    output           enc_free,
    output           dmp_free,
    output reg       pick_slot_valid,
    output reg [2:0] pick_slot_index,

    // registered preemption candidate
    output reg       pre_valid,
    output reg [2:0] pre_slot_index,

    // preempted slot bookkeeping
    output                    preempt_charged,
    output [             2:0] preempt_queue,
    output [CHARGE_WIDTH-1:0] preempt_charge
);

  `include "tf_defs.vh"

  localparam SLOTS = 2 * ENGINES;
  localparam REMAIN_WIDTH = CHARGE_WIDTH;
  localparam [3:0] RESOURCE_ENC = SLOTS;
  localparam [3:0] RESOURCE_DMP = SLOTS + 1;

  integer                            free_slot;
  integer                            free_engine;
  integer                            preempt_index;
  integer                            claim_slot;
  integer                            claim_engine;

  reg     [               SLOTS-1:0] sch_claim;
  reg                                sch_enc_claim;
  reg                                sch_dmp_claim;
  reg     [               SLOTS-1:0] sch_slot_latency;
  reg     [               SLOTS-1:0] sch_slot_charged;
  reg     [             SLOTS*3-1:0] sch_slot_queue;
  reg     [  SLOTS*CHARGE_WIDTH-1:0] sch_slot_charge;
  reg     [               SLOTS-1:0] sch_started_d;
  reg     [             ENGINES-1:0] sch_preempted;
  reg     [ENGINES*REMAIN_WIDTH-1:0] sch_remaining;
  wire    [               SLOTS-1:0] slot_free;

  assign slot_free = ~eng_slot_busy & ~sch_claim;
  assign enc_free = !enc_unit_busy && !sch_enc_claim;
  assign dmp_free = !dmp_unit_busy && !sch_dmp_claim;

  assign preempt_charged = sch_slot_charged[preempt_slot];
  assign preempt_queue = sch_slot_queue[3*preempt_slot+:3];
  assign preempt_charge = sch_slot_charge[CHARGE_WIDTH*preempt_slot+:CHARGE_WIDTH];

  // We prefer slot 0 of an idle engine, so that every engine gets a job, and
  // otherwise take the lowest free slot.
  always @(*) begin
    pick_slot_valid = 1'b0;
    pick_slot_index = 3'd0;
    for (free_slot = SLOTS - 1; free_slot >= 0; free_slot = free_slot - 1) begin
      if (slot_free[free_slot]) begin
        pick_slot_valid = 1'b1;
        pick_slot_index = free_slot[2:0];
      end
    end
    for (free_engine = ENGINES - 1; free_engine >= 0; free_engine = free_engine - 1) begin
      if (slot_free[2*free_engine] && slot_free[2*free_engine+1]) begin
        pick_slot_index = {free_engine[1:0], 1'b0};
      end
    end
  end

  // preemption candidate
  reg                    pre_found;
  reg [             2:0] pre_found_index;
  reg [REMAIN_WIDTH-1:0] pre_found_remaining;
  reg [       SLOTS-1:0] pre_candidate;

  always @(*) begin
    pre_found = 1'b0;
    pre_found_index = 3'd0;
    pre_found_remaining = {REMAIN_WIDTH{1'b1}};
    for (preempt_index = 0; preempt_index < SLOTS; preempt_index = preempt_index + 1) begin
      pre_candidate[preempt_index] = eng_slot_busy[preempt_index] &&
          !eng_slot_started[preempt_index] && eng_slot_started[preempt_index^1] &&
          !sch_claim[preempt_index] && !sch_slot_latency[preempt_index] &&
          !sch_preempted[preempt_index/2];
      if (pre_candidate[preempt_index] && (!pre_found ||
          sch_remaining[REMAIN_WIDTH*(preempt_index/2)+:REMAIN_WIDTH] < pre_found_remaining)) begin
        pre_found = 1'b1;
        pre_found_index = preempt_index[2:0];
        pre_found_remaining = sch_remaining[REMAIN_WIDTH*(preempt_index/2)+:REMAIN_WIDTH];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
      pre_slot_index <= 3'd0;
    end else begin
      pre_valid <= pre_found;
      pre_slot_index <= pre_found_index;
    end
  end

  // unit claims
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_enc_claim <= 1'b0;
      sch_dmp_claim <= 1'b0;
    end else begin
      if (decide_valid && decide_resource == RESOURCE_ENC) begin
        sch_enc_claim <= 1'b1;
      end else if (enc_unit_busy || (fire_drop && fire_resource == RESOURCE_ENC)) begin
        sch_enc_claim <= 1'b0;
      end
      if (decide_valid && decide_resource == RESOURCE_DMP) begin
        sch_dmp_claim <= 1'b1;
      end else if (dmp_unit_busy || (fire_drop && fire_resource == RESOURCE_DMP)) begin
        sch_dmp_claim <= 1'b0;
      end
    end
  end

  // slot claims and running estimates
  wire [SLOTS-1:0] sch_started_rise = eng_slot_started & ~sch_started_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_claim <= {SLOTS{1'b0}};
      sch_slot_latency <= {SLOTS{1'b0}};
      sch_slot_charged <= {SLOTS{1'b0}};
      sch_slot_queue <= {SLOTS * 3{1'b0}};
      sch_slot_charge <= {SLOTS * CHARGE_WIDTH{1'b0}};
      sch_started_d <= {SLOTS{1'b0}};
      sch_preempted <= {ENGINES{1'b0}};
      sch_remaining <= {ENGINES * REMAIN_WIDTH{1'b0}};
    end else begin
      sch_started_d <= eng_slot_started;
      for (claim_slot = 0; claim_slot < SLOTS; claim_slot = claim_slot + 1) begin
        if (decide_valid && decide_resource == claim_slot[3:0]) begin
          sch_claim[claim_slot] <= 1'b1;
        end else if (eng_slot_busy[claim_slot] ||
                     (fire_drop && fire_resource == claim_slot[3:0])) begin
          sch_claim[claim_slot] <= 1'b0;
        end
        if (fire_take && fire_resource == claim_slot[3:0]) begin
          sch_slot_latency[claim_slot] <= fire_latency;
          sch_slot_charged[claim_slot] <= !fire_latency;
          sch_slot_queue[3*claim_slot+:3] <= fire_queue;
        end
        if (charge_valid && charge_resource == claim_slot[3:0]) begin
          sch_slot_charge[CHARGE_WIDTH*claim_slot+:CHARGE_WIDTH] <= charge_amount;
        end
      end
      for (claim_engine = 0; claim_engine < ENGINES; claim_engine = claim_engine + 1) begin
        if (sch_started_rise[2*claim_engine]) begin
          sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] <=
              sch_slot_charge[CHARGE_WIDTH*(2*claim_engine)+:CHARGE_WIDTH];
        end else if (sch_started_rise[2*claim_engine+1]) begin
          sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] <=
              sch_slot_charge[CHARGE_WIDTH*(2*claim_engine+1)+:CHARGE_WIDTH];
        end else if (sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] != 0) begin
          sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] <=
              sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] - 1'b1;
        end
        if (sch_started_rise[2*claim_engine] || sch_started_rise[2*claim_engine+1]) begin
          sch_preempted[claim_engine] <= 1'b0;
        end else if (preempt_take && preempt_slot[2:1] == claim_engine[1:0]) begin
          sch_preempted[claim_engine] <= 1'b1;
        end
      end
    end
  end

endmodule
