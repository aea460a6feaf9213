// Log of the dispatches, starts, cancels and returns at the ports of tf_sch, with the scheduling rules seen there
module tf_tb_sch_mon #(
    parameter QUEUES    = 8,
    parameter ENGINES   = 4,
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,

    input [       QUEUES-1:0] qm_head_valid,
    input [QUEUES*JOB_WIDTH-1:0] qm_head_job,
    input [       QUEUES-1:0] sch_head_pop,
    input [     4*QUEUES-1:0] qm_inflight_cap,
    input [       QUEUES-1:0] qm_latency_class,

    input [2*ENGINES-1:0] eng_slot_busy,
    input [2*ENGINES-1:0] eng_slot_started,

    input [  ENGINES-1:0] sch_job_valid,
    input                 sch_job_slot,
    input [JOB_WIDTH-1:0] sch_job_word,

    input       cmd_valid,
    input       cmd_ready,
    input [1:0] cmd_engine,
    input       cmd_slot,
    input       cmd_cancel,

    input [ENGINES-1:0] sch_cancel_valid,
    input               sch_cancel_slot,
    input [ENGINES-1:0] eng_cancel_ready,

    input                 sch_enc_job_valid,
    input                 enc_job_ready,
    input [JOB_WIDTH-1:0] sch_enc_job_word,
    input                 enc_unit_busy,
    input                 sch_dmp_job_valid,
    input                 dmp_job_ready,
    input [JOB_WIDTH-1:0] sch_dmp_job_word,
    input                 dmp_unit_busy,

    input                 sch_return_valid,
    input                 sch_return_ready,
    input [JOB_WIDTH-1:0] sch_return_job,

    input       end_valid,
    input       end_ready,
    input [6:0] end_handle
);

  import tf_tb_pkg::*;

  localparam int SLOTS = 2 * ENGINES;
  localparam int HANDLES = QUEUES * TF_JOB_ENTRIES;

  // A latency-class queue counts as a candidate once the port view has shown
  // it waiting with a free resource for this many cycles. The margin covers
  // the registered view of the heads, the three held cycles after a pop or
  // return and the decision register, so from then on a round-robin queue
  // is decided only before it, as the decision pending when it began to wait.
  localparam int SETTLE_CYCLES = 8;

  // Counted cycles a settled latency candidate may wait for a pop, the
  // progress bound of the scheduler
  localparam int PROGRESS_CYCLES = 16;

  // A slot that has just been given a job may show busy a few cycles later
  localparam int CLAIM_CYCLES = 4;

  // A change of the cap reaches the decision a few cycles late, so a pop is
  // judged against the largest cap of the last cycles
  localparam int CAP_HISTORY = 4;

  // Dispatch index held by each slot, and of the job that started last on each engine
  int slot_job[SLOTS];
  int running_job[ENGINES];
  logic [SLOTS-1:0] started_before;
  logic [SLOTS-1:0] busy_before;

  // Rule state
  bit reset_seen = 0;
  int cancels_in_run[ENGINES];
  bit cancel_pending[SLOTS];
  int slot_claim[SLOTS];
  job_word_t cancelled[$];
  bit handle_open[HANDLES];
  int inflight[QUEUES];
  int cap_history[QUEUES][CAP_HISTORY];
  bit delivery_open;
  job_word_t popped_word;
  job_word_t head_before[QUEUES];
  int settled[QUEUES];
  longint wait_start[QUEUES];
  bit overtaken[QUEUES];
  longint last_fire_cycle[QUEUES];
  int latency_wait;
  int enc_claim;
  int dmp_claim;

  // Load command whose fill tf_rr runs. cmd_ready is high while the fill side
  // is idle and always beside a cancel, so the fill has ended once cmd_ready
  // has been low and is high again without a cancel.
  int fill_job;
  bit fill_busy_seen;

  // Port trace of the cycles from +sch_trace_from to +sch_trace_to
  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    if (!$value$plusargs("sch_trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("sch_trace_to=%d", trace_to)) trace_to = trace_from + 200;
  end

  function automatic int job_op(job_word_t word);
    return int'(word[TF_JOB_DESC_LSB+TF_D0_OP_LSB+:TF_D0_OP_WIDTH]);
  endfunction

  function automatic int handle_queue(int handle);
    return handle / TF_JOB_ENTRIES;
  endfunction

  function automatic int acting_cap(int queue);
    int cap = int'(qm_inflight_cap[4*queue+:4]);
    return cap == 0 ? 1 : cap;
  endfunction

  function automatic string job_name(job_word_t word);
    return $sformatf("job %08h of queue %0d", job_tag(word), job_queue(word));
  endfunction

  // Messages are formatted only for a broken rule, because the rules run every cycle
  function automatic void broken(string message);
    fail($sformatf("scheduler rule at cycle %0d: %s", tf_tb_top.cycle, message));
  endfunction

  // What the ports show of a waiting queue, for the message of a broken rule
  function automatic string waiting_state(int queue);
    string slots;
    job_word_t head;
    head = job_word_t'(qm_head_job[JOB_WIDTH*queue+:JOB_WIDTH]);
    slots = "";
    for (int slot = 0; slot < SLOTS; slot++)
    slots = {slots, eng_slot_busy[slot] ? "b" : cancel_pending[slot] ? "c" :
             slot_claim[slot] != 0 ? "d" : "-"};
    return $sformatf("head %s of operation %0d, %0d of %0d in flight, slots %s, units %0d%0d, delivery %0s",
                     job_name(head), job_op(head), inflight[queue], acting_cap(queue), slots,
                     enc_unit_busy, dmp_unit_busy, delivery_open ? "open" : "closed");
  endfunction

  // A resource of the head's kind that no dispatch on its way has claimed
  function automatic bit resource_free(job_word_t head);
    int free_slots;
    bit popped_decode;
    popped_decode = delivery_open && job_op(popped_word) == TF_OP_DECODE;
    case (job_op(head))
      TF_OP_ENCODE:
      return !enc_unit_busy && enc_claim == 0 &&
          !(delivery_open && job_op(popped_word) == TF_OP_ENCODE);
      TF_OP_DEMAP:
      return !dmp_unit_busy && dmp_claim == 0 &&
          !(delivery_open && job_op(popped_word) == TF_OP_DEMAP);
      default: begin
        free_slots = 0;
        for (int slot = 0; slot < SLOTS; slot++)
        if (!eng_slot_busy[slot] && !cancel_pending[slot] && slot_claim[slot] == 0) free_slots++;
        return free_slots > int'(popped_decode);
      end
    endcase
  endfunction

  // A round-robin pop while a latency-class queue waits is the decision that
  // was pending when the wait began, held while the output register was busy
  // (or a return of its queue was being taken) and fired in the first cycle
  // it could. Only one such pop is allowed per wait.
  function automatic void check_overtake(int popped_queue, job_word_t pop_word);
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (settled[queue] < SETTLE_CYCLES) continue;
      if (overtaken[queue]) begin
        broken($sformatf(
           "%s popped while latency-class queue %0d waited %0d cycles with a free resource, the second round-robin pop of its wait (%s)",
           job_name(pop_word), queue, settled[queue], waiting_state(queue)));
        return;
      end
      if (last_fire_cycle[popped_queue] >= wait_start[queue] - 1) begin
        broken($sformatf(
           "%s popped while latency-class queue %0d waited %0d cycles with a free resource, and its decision could have fired at cycle %0d (%s)",
           job_name(pop_word), queue, settled[queue], last_fire_cycle[popped_queue],
           waiting_state(queue)));
        return;
      end
    end
    for (int queue = 0; queue < QUEUES; queue++) if (settled[queue] >= SETTLE_CYCLES) overtaken[queue] = 1;
  endfunction

  // One line per cycle, queues from 0 on the left
  function automatic void trace_cycle(longint now);
    string heads;
    string slots;
    heads = "";
    for (int queue = 0; queue < QUEUES; queue++) begin
      job_word_t head;
      head = job_word_t'(qm_head_job[JOB_WIDTH*queue+:JOB_WIDTH]);
      heads = {heads, $sformatf(" %0d:%s%s%0d/%0d%s%0d", queue, qm_latency_class[queue] ? "L" : "r",
                                qm_head_valid[queue] ? $sformatf("%0h.%0d", job_tag(head),
                                job_op(head)) : "-", inflight[queue], acting_cap(queue),
                                sch_head_pop[queue] ? "P" : "", settled[queue])};
    end
    slots = "";
    for (int slot = 0; slot < SLOTS; slot++)
    slots = {slots, eng_slot_busy[slot] ? (eng_slot_started[slot] ? "s" : "b") :
             cancel_pending[slot] ? "c" : slot_claim[slot] != 0 ? "d" : "-"};
    $display("sch trace %0d:%s | slots %s cmd %0d%0d%0d e%0d s%0d job %0h enc %0d%0d%0d dmp %0d%0d%0d ret %0d%0d open %0d wait %0d",
             now, heads, slots, cmd_valid, cmd_ready, cmd_cancel, cmd_engine, cmd_slot,
             sch_job_valid, sch_enc_job_valid, enc_job_ready, enc_unit_busy, sch_dmp_job_valid,
             dmp_job_ready, dmp_unit_busy, sch_return_valid, sch_return_ready, delivery_open,
             latency_wait);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (slot_job[slot]) slot_job[slot] = -1;
      foreach (running_job[engine]) running_job[engine] = -1;
      started_before = '0;
      busy_before = '0;
      foreach (cancels_in_run[engine]) cancels_in_run[engine] = 0;
      foreach (cancel_pending[slot]) cancel_pending[slot] = 0;
      foreach (slot_claim[slot]) slot_claim[slot] = 0;
      cancelled.delete();
      foreach (handle_open[handle]) handle_open[handle] = 0;
      foreach (inflight[queue]) inflight[queue] = 0;
      foreach (cap_history[queue, age]) cap_history[queue][age] = 1;
      foreach (settled[queue]) settled[queue] = 0;
      foreach (overtaken[queue]) overtaken[queue] = 0;
      foreach (last_fire_cycle[queue]) last_fire_cycle[queue] = tf_tb_top.cycle;
      delivery_open = 0;
      latency_wait = 0;
      enc_claim = 0;
      dmp_claim = 0;
      fill_job = -1;
      fill_busy_seen = 0;
      reset_seen = 1;
    end else if (reset_seen) begin
      longint now;
      bit popped;
      int popped_queue;
      job_word_t pop_word;
      bit settled_latency;
      int settled_queue;
      bit held;
      bit register_busy;
      now = tf_tb_top.cycle;

      // output register of tf_sch, before this cycle's delivery
      register_busy = delivery_open || cmd_valid || sch_enc_job_valid || sch_dmp_job_valid;

      // starts
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (eng_slot_started[slot] && !started_before[slot]) begin
          running_job[slot/2] = slot_job[slot];
          cancels_in_run[slot/2] = 0;
          if (slot_job[slot] >= 0) sch_dispatches[slot_job[slot]].started = now;
        end
      end
      started_before = eng_slot_started;

      // slots emptied
      for (int slot = 0; slot < SLOTS; slot++)
      if (busy_before[slot] && !eng_slot_busy[slot] && slot_job[slot] >= 0 &&
          sch_dispatches[slot_job[slot]].freed < 0)
        sch_dispatches[slot_job[slot]].freed = now;
      busy_before = eng_slot_busy;

      // claims of slots and units by the dispatches of the last cycles
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (eng_slot_busy[slot]) slot_claim[slot] = 0;
        else if (slot_claim[slot] > 0) slot_claim[slot]--;
      end
      if (enc_claim > 0) enc_claim--;
      if (dmp_claim > 0) dmp_claim--;

      // cancels taken by the engine
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (sch_cancel_valid[engine] && eng_cancel_ready[engine]) begin
          sch_preemption_t preemption;
          int slot;
          int other;
          slot = 2 * engine + int'(sch_cancel_slot);
          other = 2 * engine + 1 - int'(sch_cancel_slot);
          preemption.at = now;
          preemption.engine = engine;
          preemption.slot = int'(sch_cancel_slot);
          preemption.displaced = slot_job[slot];
          preemption.displaced_started = eng_slot_started[slot];
          preemption.running = running_job[engine];
          preemption.running_on = eng_slot_busy[other] && eng_slot_started[other] &&
              slot_job[other] == running_job[engine];
          sch_preemptions.push_back(preemption);

          cancels_in_run[engine]++;
          if (cancels_in_run[engine] > 1)
            broken($sformatf(
               "second preemption on engine %0d during the run of one job", engine));
          if (slot_job[slot] < 0)
            broken($sformatf(
               "engine %0d took a cancel of slot %0d, which holds no dispatched job", engine,
               preemption.slot));
          if (slot_job[slot] >= 0) begin
            job_word_t displaced;
            displaced = sch_dispatches[slot_job[slot]].word;
            if (job_latency(displaced))
              broken({"latency-class ", job_name(displaced), " preempted"});
            if (eng_slot_started[slot] || sch_dispatches[slot_job[slot]].started >= 0)
              broken({
                 job_name(displaced), " preempted after its start"});
            cancelled.push_back(displaced);
          end
          cancel_pending[slot] = 1;
          slot_job[slot] = -1;
        end
      end
      if (cmd_valid && cmd_ready && cmd_cancel) cancel_pending[2*int'(cmd_engine)+int'(cmd_slot)] = 0;

      // dispatches
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (sch_job_valid[engine]) begin
          sch_dispatch_t dispatch;
          int slot;
          slot = 2 * engine + int'(sch_job_slot);
          dispatch.at = now;
          dispatch.engine = engine;
          dispatch.slot = int'(sch_job_slot);
          dispatch.word = job_word_t'(sch_job_word);
          dispatch.started = -1;
          dispatch.freed = -1;
          dispatch.filled = -1;
          if (eng_slot_busy[slot] || slot_claim[slot] != 0 || cancel_pending[slot])
            broken($sformatf(
               "%s dispatched to engine %0d slot %0d, which is %s", job_name(dispatch.word),
               engine, dispatch.slot, eng_slot_busy[slot] ? "busy" : cancel_pending[slot] ?
               "emptied by a cancel that tf_rr has not taken" : "claimed by the dispatch before"));
          if (job_op(dispatch.word) != TF_OP_DECODE)
            broken({
               job_name(dispatch.word), " of another operation dispatched to an engine"});
          slot_job[slot] = sch_dispatches.size();
          slot_claim[slot] = CLAIM_CYCLES;
          sch_dispatches.push_back(dispatch);
        end
      end

      // fills of tf_rr
      if (fill_job >= 0) begin
        if (!cmd_ready) fill_busy_seen = 1;
        else if (fill_busy_seen && !cmd_cancel) begin
          sch_dispatches[fill_job].filled = now;
          fill_job = -1;
        end
      end
      if (cmd_valid && cmd_ready && !cmd_cancel) begin
        fill_job = sch_dispatches.size() - 1;
        fill_busy_seen = 0;
      end
      if (sch_enc_job_valid && enc_job_ready) begin
        if (enc_unit_busy)
          broken({job_name(job_word_t'(sch_enc_job_word)), " given to a busy encoder"});
        if (job_op(job_word_t'(sch_enc_job_word)) != TF_OP_ENCODE)
          broken({
             job_name(job_word_t'(sch_enc_job_word)), " of another operation given to the encoder"});
        enc_claim = CLAIM_CYCLES;
      end
      if (sch_dmp_job_valid && dmp_job_ready) begin
        if (dmp_unit_busy)
          broken({job_name(job_word_t'(sch_dmp_job_word)), " given to a busy demap job unit"});
        if (job_op(job_word_t'(sch_dmp_job_word)) != TF_OP_DEMAP)
          broken({
             job_name(job_word_t'(sch_dmp_job_word)), " of another operation given to the demap job unit"});
        dmp_claim = CLAIM_CYCLES;
      end

      // the popped job is the one delivered
      if (|sch_job_valid || (sch_enc_job_valid && enc_job_ready) ||
          (sch_dmp_job_valid && dmp_job_ready)) begin
        job_word_t delivered;
        delivered = |sch_job_valid ? job_word_t'(sch_job_word) :
            sch_enc_job_valid ? job_word_t'(sch_enc_job_word) : job_word_t'(sch_dmp_job_word);
        if (!delivery_open || delivered != popped_word)
          broken({
             job_name(delivered), " delivered, which is not the job popped last"});
        delivery_open = 0;
      end

      // returns to tf_qm
      if (sch_return_valid && sch_return_ready) begin
        sch_return_t returned;
        int handle;
        returned.at = now;
        returned.word = job_word_t'(sch_return_job);
        sch_returns.push_back(returned);
        if (cancelled.size() == 0 || cancelled[0] != returned.word)
          broken({
             job_name(returned.word), " returned, which is not the job cancelled first"});
        if (cancelled.size() != 0) void'(cancelled.pop_front());
        handle = int'(returned.word[TF_JOB_HANDLE_WIDTH-1:0]);
        if (!handle_open[handle])
          broken({job_name(returned.word), " returned while not in flight"});
        if (handle_open[handle]) inflight[handle_queue(handle)]--;
        handle_open[handle] = 0;
      end

      // end reports accepted by tf_qm
      if (end_valid && end_ready) begin
        int handle;
        handle = int'(end_handle);
        if (!handle_open[handle])
          broken($sformatf(
             "end report of handle %0d of queue %0d, which has no job in flight", handle % TF_JOB_ENTRIES,
             handle_queue(handle)));
        if (handle_open[handle]) inflight[handle_queue(handle)]--;
        handle_open[handle] = 0;
      end

      // pops, the cap and the latency class first
      popped = 0;
      popped_queue = -1;
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (sch_head_pop[queue]) begin
          popped = 1;
          popped_queue = queue;
        end
      end
      settled_latency = 0;
      settled_queue = -1;
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (settled[queue] >= SETTLE_CYCLES) begin
          settled_latency = 1;
          settled_queue = queue;
        end
      end
      if (popped) begin
        int handle;
        int cap;
        pop_word = job_word_t'(qm_head_job[JOB_WIDTH*popped_queue+:JOB_WIDTH]);
        handle = int'(pop_word[TF_JOB_HANDLE_WIDTH-1:0]);
        if (delivery_open)
          broken({job_name(pop_word), " popped before the job popped last was delivered"});
        if (handle_queue(handle) != popped_queue)
          broken({
             job_name(pop_word), $sformatf(" popped from the head of queue %0d", popped_queue)});
        if (handle_open[handle])
          broken({job_name(pop_word), " popped while it is in flight"});
        cap = acting_cap(popped_queue);
        foreach (cap_history[popped_queue][age])
        if (cap_history[popped_queue][age] > cap) cap = cap_history[popped_queue][age];
        if (inflight[popped_queue] >= cap)
          broken($sformatf(
             "%s popped with %0d jobs of its queue in flight, cap %0d", job_name(pop_word),
             inflight[popped_queue], cap));
        if (!qm_latency_class[popped_queue]) check_overtake(popped_queue, pop_word);
        handle_open[handle] = 1;
        inflight[popped_queue]++;
        delivery_open = 1;
        popped_word = pop_word;
      end

      // a settled latency candidate is popped within the progress bound
      held = (cmd_valid && !cmd_ready) || (sch_enc_job_valid && !enc_job_ready) ||
          (sch_dmp_job_valid && !dmp_job_ready);
      if (popped || !settled_latency) latency_wait = 0;
      else if (!held) latency_wait++;
      if (latency_wait > PROGRESS_CYCLES)
        broken($sformatf(
           "latency-class queue %0d waited %0d counted cycles with a free resource and no pop (%s)",
           settled_queue, latency_wait, waiting_state(settled_queue)));
      if (latency_wait > PROGRESS_CYCLES) latency_wait = 0;

      if (trace_from >= 0 && now >= trace_from && now <= trace_to) trace_cycle(now);

      // cycles in which a decision of each queue could have fired
      for (int queue = 0; queue < QUEUES; queue++)
      if (!register_busy && !(sch_return_valid && job_queue(job_word_t'(sch_return_job)) == queue))
        last_fire_cycle[queue] = now;

      // latency candidates as the ports show them, for the next cycle
      for (int queue = 0; queue < QUEUES; queue++) begin
        job_word_t head;
        bit candidate;
        for (int age = CAP_HISTORY - 1; age > 0; age--)
        cap_history[queue][age] = cap_history[queue][age-1];
        cap_history[queue][0] = acting_cap(queue);
        if (!qm_latency_class[queue]) begin
          settled[queue] = 0;
          continue;
        end
        head = job_word_t'(qm_head_job[JOB_WIDTH*queue+:JOB_WIDTH]);
        candidate = qm_head_valid[queue] && qm_latency_class[queue] && !sch_head_pop[queue] &&
            !(sch_return_valid && job_queue(job_word_t'(sch_return_job)) == queue) &&
            inflight[queue] < acting_cap(queue) && resource_free(head) &&
            (settled[queue] == 0 || head == head_before[queue]);
        settled[queue] = candidate ? settled[queue] + 1 : 0;
        if (settled[queue] == SETTLE_CYCLES) begin
          wait_start[queue] = now + 1;
          overtaken[queue] = 0;
        end
        head_before[queue] = head;
      end
    end
  end

  final
    if (reset_seen)
      $display("scheduler monitor: %0d dispatches, %0d preemptions, %0d returns checked",
               sch_dispatches.size(), sch_preemptions.size(), sch_returns.size());

endmodule

bind tf_sch tf_tb_sch_mon #(
    .QUEUES   (QUEUES),
    .ENGINES  (ENGINES),
    .JOB_WIDTH(JOB_WIDTH)
) u_tb_sch_mon (
    .clk              (clk),
    .rst_n            (rst_n),
    .qm_head_valid    (qm_head_valid),
    .qm_head_job      (qm_head_job),
    .sch_head_pop     (sch_head_pop),
    .qm_inflight_cap  (qm_inflight_cap),
    .qm_latency_class (qm_latency_class),
    .eng_slot_busy    (eng_slot_busy),
    .eng_slot_started (eng_slot_started),
    .sch_job_valid    (sch_job_valid),
    .sch_job_slot     (sch_job_slot),
    .sch_job_word     (sch_job_word),
    .cmd_valid        (cmd_valid),
    .cmd_ready        (cmd_ready),
    .cmd_engine       (cmd_engine),
    .cmd_slot         (cmd_slot),
    .cmd_cancel       (cmd_cancel),
    .sch_cancel_valid (sch_cancel_valid),
    .sch_cancel_slot  (sch_cancel_slot),
    .eng_cancel_ready (eng_cancel_ready),
    .sch_enc_job_valid(sch_enc_job_valid),
    .enc_job_ready    (enc_job_ready),
    .sch_enc_job_word (sch_enc_job_word),
    .enc_unit_busy    (enc_unit_busy),
    .sch_dmp_job_valid(sch_dmp_job_valid),
    .dmp_job_ready    (dmp_job_ready),
    .sch_dmp_job_word (sch_dmp_job_word),
    .dmp_unit_busy    (dmp_unit_busy),
    .sch_return_valid (sch_return_valid),
    .sch_return_ready (sch_return_ready),
    .sch_return_job   (sch_return_job),
    .end_valid        (end_valid),
    .end_ready        (end_ready),
    .end_handle       (end_handle)
);
