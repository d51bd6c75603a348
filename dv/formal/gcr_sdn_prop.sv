`include "gcr_defs.vh"

// Without GCR_SDN_BOUND the port rules are checked against a slot model kept here. With it,
// only the completion bounds are checked, on the steady traffic of gcr_fv_sdn_bound, and
// GCR_SDN_DEADLINE adds the deadlines that make the FENCE bound inductive.
module gcr_sdn_prop #(
    parameter int NCORES = 2,
    parameter int NDOMAINS = 2,
    parameter int SET_W = 2
) (
    input logic clk,
    input logic rst,

    input logic [      NCORES-1:0] s_fence_valid,
    input logic [      NCORES-1:0] s_fence_ready,
    input logic [    NCORES*2-1:0] s_fence_op,
    input logic [      NCORES-1:0] s_fence_done_valid,
    input logic [      NCORES-1:0] s_fence_done_ready,
    input logic [    2*NCORES-1:0] fence_hold,
    input logic                    walk_hold,
    input logic                    walk_write_wait,
    input logic [2*NCORES*NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain,
    input logic [ `GCR_NBANKS-1:0] mop_starve,
    input logic                    flush_fence_valid,
    input logic [`GCR_FENCE_W-1:0] flush_fence,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] flush_slot,
    input logic [      NCORES-1:0] stat_fence,

    // internal state, read by the model and for the induction
    input logic [NCORES*`GCR_FENCE_W-1:0] port_filters,
    input logic [NCORES*`GCR_FENCE_SLOTS*2-1:0] state_reg,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] fence_reg,
    input logic [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] filter_reg,
    input logic [NCORES*`GCR_FENCE_SLOTS*2-1:0] age_reg,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] drained_reg,
    input logic [NCORES-1:0] order_reg,
    input logic dq_valid_reg,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] slot_busy,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] complete,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] checked_reg,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] fence_active
`ifdef GCR_SDN_DEADLINE
    ,
    // broadcast choice and the ops unit's registers, for the deadline proof
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] pick,
    input logic [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] s2_slots,
    input logic [NCORES*`GCR_FENCE_SLOTS-1:0] gen_pending,
    input logic gen_active,
    input logic [$clog2(NCORES*`GCR_FENCE_SLOTS)-1:0] gen_slot,
    input logic [NDOMAINS-1:0] gen_left,
    input logic [`GCR_DOM_W-1:0] gen_domain,
    input logic stage_valid,
    input logic [`GCR_BANK_W-1:0] stage_bank,
    input logic [$clog2(NCORES*`GCR_FENCE_SLOTS)-1:0] stage_slot,
    input logic new_valid,
    input logic [$clog2(NCORES*`GCR_FENCE_SLOTS)-1:0] new_slot,
    input logic [`GCR_FENCE_W-1:0] new_filter,
    input logic [NCORES*`GCR_FENCE_SLOTS*$clog2(NCORES*`GCR_FENCE_SLOTS)-1:0] order_slots,
    input logic [$clog2(NCORES*`GCR_FENCE_SLOTS):0] order_head,
    input logic [$clog2(NCORES*`GCR_FENCE_SLOTS):0] order_tail,
    input logic [NCORES*`GCR_FENCE_SLOTS*`GCR_NBANKS*(SET_W+1)-1:0] left,
    input logic [`GCR_NBANKS*4-1:0] bank_valid,
    input logic [`GCR_NBANKS*4*$clog2(NCORES*`GCR_FENCE_SLOTS)-1:0] bank_slots,
    input logic [`GCR_NBANKS*2-1:0] bank_head,
    input logic [`GCR_NBANKS*2-1:0] bank_tail,
    input logic [`GCR_NBANKS*3-1:0] bank_count,
    input logic [`GCR_NBANKS-1:0] bank_turn,
    input logic [`GCR_NBANKS-1:0] bank_waits
`endif
);

  localparam int FENCE_W = `GCR_FENCE_W;
  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);

  // Ports take nothing while an earlier acceptance waits, so the operations not yet
  // broadcast were all accepted in one cycle, at most one per core.
  localparam int QDEPTH = NCORES;
  localparam int QCOUNT_W = $clog2(QDEPTH + 1);

  // every probe of every core's fence placed twice over, a scan pass and the pipeline
  localparam int DONE_BOUND = 2 * NCORES * NDOMAINS + (1 << SET_W) + 8;

  // Two slots per core: a slot completes within SLOT_BOUND cycles of its broadcast, given two
  // cycles for every probe of every slot (a bank takes probes and scan reads in turn) and
  // one to complete, or two cycles for every read of its scan pass and one to complete. A
  // probe issued before any new scan can read a bank is charged one cycle, and that saving
  // pays for staging and popping the last probe. A FENCE adds NCORES - 1 cycles behind the
  // broadcasts of its cycle, the cycle of its own and one to show done.
  localparam int PROBE_BOUND = 2 * SLOTS * NDOMAINS + 1;
  localparam int SCAN_BOUND = 2 * (1 << SET_W) + 1;
  localparam int SLOT_BOUND = PROBE_BOUND > SCAN_BOUND ? PROBE_BOUND : SCAN_BOUND;
  localparam int FENCE_BOUND = SLOT_BOUND + NCORES + 1;

  // batch with two slots per core: the second INVAL waits NCORES + 1 cycles for the port
  // and is then bound like a FENCE, and the ORDER is taken within two cycles of a slot freeing
  localparam int BATCH_DEADLINE_BOUND = FENCE_BOUND + NCORES + 1;

  // Batch: the second INVAL is taken within NCORES + 1 cycles of the first (the other
  // acceptances of that cycle and a domain flush go out first) and completes within a
  // FENCE's bound (its probes one domain a cycle behind those of every slot ahead, or its
  // scan pass of 2^SET_W sets per bank alternating with probes, then S2 and the age 2
  // settle). The ORDER is taken within NCORES + 1 cycles of the first slot freeing, and its
  // done comes at the latest two cycles after that or one cycle after the later INVAL.
  localparam int BATCH_BOUND = DONE_BOUND + NCORES + 3;
  localparam int AGE_W = $clog2(BATCH_BOUND) + 1;

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  // reset in the first cycle
  always_comb if (init_reg) assume (rst);

  wire [NCORES-1:0] accepted = s_fence_valid & s_fence_ready;
  wire [NCORES-1:0] done_taken = s_fence_done_valid & s_fence_done_ready;
  wire hold = fence_hold != '0 || walk_hold || mop_starve != '0;

  // drain column of each slot (l1 l, slot s at bit l*SLOTS+s)
  logic [SLOTS-1:0] drain_low;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      drain_low[s] = 1'b1;
      for (int l = 0; l < 2 * NCORES; l++) begin
        if (fence_drain[l*SLOTS+s]) drain_low[s] = 1'b0;
      end
    end
  end

  logic [NCORES-1:0] op_order;
  logic [NCORES-1:0] op_inval;

  always_comb begin
    for (int c = 0; c < NCORES; c++) begin
      op_order[c] = s_fence_op[c*2+:2] == `GCR_FOP_ORDER;
      op_inval[c] = s_fence_op[c*2+:2] == `GCR_FOP_INVAL;
    end
  end

  wire [NCORES-1:0] takes_slot = accepted & ~op_order;

`ifndef GCR_SDN_BOUND
  // slot model: each operation takes the lower free slot of its core, an INVAL frees it
  // when complete, a FENCE when its done is taken
  logic [SLOTS-1:0] inval_reg;
  logic [SLOTS-1:0] fence_model_reg;
  logic [SLOTS-1:0] fence_complete_reg;
  logic [SLOTS-1:0] broadcast_reg;
  logic [SLOTS*2-1:0] settle_reg;
  logic [SLOTS-1:0] drain_seen_reg;
  logic [SLOTS-1:0] window_reg;
  logic [SLOTS-1:0] earlier_reg;

  // FENCE or ORDER waiting for done, per core
  logic [NCORES-1:0] waiting_reg;
  logic [NCORES-1:0] order_model_reg;

  // operations accepted and not yet broadcast, oldest first; the head is broadcast now
  logic [QDEPTH*SLOT_W-1:0] queue_slot_reg;
  logic [QDEPTH*FENCE_W-1:0] queue_filter_reg;
  logic [QCOUNT_W-1:0] queue_count_reg;

  wire [SLOTS-1:0] occupied = inval_reg | fence_model_reg;
  wire [SLOT_W-1:0] head_slot = queue_slot_reg[0+:SLOT_W];
  wire [FENCE_W-1:0] head_filter = queue_filter_reg[0+:FENCE_W];
  wire broadcast_now = queue_count_reg != '0;

  logic [NCORES-1:0] core_full;
  logic [NCORES-1:0] core_earlier;
  logic [NCORES-1:0] core_fence_complete;
  logic [SLOTS-1:0] alloc;

  always_comb begin
    for (int c = 0; c < NCORES; c++) begin
      core_full[c] = occupied[c*2] && occupied[c*2+1];
      core_earlier[c] = earlier_reg[c*2] || earlier_reg[c*2+1];
      core_fence_complete[c] = fence_complete_reg[c*2] || fence_complete_reg[c*2+1];
      alloc[c*2] = takes_slot[c] && !occupied[c*2];
      alloc[c*2+1] = takes_slot[c] && occupied[c*2] && !occupied[c*2+1];
    end
  end

  // queue after this cycle's broadcast and acceptances, in core order
  logic [QDEPTH*SLOT_W-1:0] queue_slot_next;
  logic [QDEPTH*FENCE_W-1:0] queue_filter_next;
  logic [QCOUNT_W-1:0] queue_count_next;
  logic queue_overflow;

  always_comb begin
    int count;
    queue_slot_next = queue_slot_reg;
    queue_filter_next = queue_filter_reg;
    count = int'(queue_count_reg);
    queue_overflow = 1'b0;
    if (broadcast_now) begin
      queue_slot_next = queue_slot_reg >> SLOT_W;
      queue_filter_next = queue_filter_reg >> FENCE_W;
      count = count - 1;
    end
    for (int c = 0; c < NCORES; c++) begin
      if (takes_slot[c]) begin
        for (int i = 0; i < QDEPTH; i++) begin
          if (count == i) begin
            queue_slot_next[i*SLOT_W+:SLOT_W] = SLOT_W'(alloc[c*2+1] ? c * 2 + 1 : c * 2);
            queue_filter_next[i*FENCE_W+:FENCE_W] = port_filters[c*FENCE_W+:FENCE_W];
          end
        end
        if (count >= QDEPTH) queue_overflow = 1'b1;
        else count = count + 1;
      end
    end
    queue_count_next = QCOUNT_W'(count);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      inval_reg <= '0;
      fence_model_reg <= '0;
      fence_complete_reg <= '0;
      broadcast_reg <= '0;
      settle_reg <= '0;
      drain_seen_reg <= '0;
      window_reg <= '0;
      earlier_reg <= '0;
      waiting_reg <= '0;
      order_model_reg <= '0;
      queue_count_reg <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc[s]) begin
          inval_reg[s] <= op_inval[s/2];
          fence_model_reg[s] <= !op_inval[s/2];
        end else if (complete[s] && inval_reg[s]) begin
          inval_reg[s] <= 1'b0;
        end else if (fence_model_reg[s] && done_taken[s/2]) begin
          fence_model_reg[s] <= 1'b0;
        end

        if (alloc[s] || (fence_model_reg[s] && done_taken[s/2])) fence_complete_reg[s] <= 1'b0;
        else if (complete[s] && fence_model_reg[s]) fence_complete_reg[s] <= 1'b1;

        // broadcast age, saturating at the settled age 2, and the slot's own drain seen low
        // since
        if (broadcast_now && head_slot == s) begin
          broadcast_reg[s]   <= 1'b1;
          settle_reg[s*2+:2] <= 2'd1;
          drain_seen_reg[s]  <= 1'b0;
        end else begin
          if (alloc[s]) broadcast_reg[s] <= 1'b0;
          if (broadcast_reg[s] && settle_reg[s*2+:2] != 2'd2) begin
            settle_reg[s*2+:2] <= settle_reg[s*2+:2] + 2'd1;
          end
          if (broadcast_reg[s] && settle_reg[s*2+:2] == 2'd2 && drain_low[s]) begin
            drain_seen_reg[s] <= 1'b1;
          end
        end

        // fills checked from the broadcast until the cycle after the first cycle from the
        // settled age with no probe or scan read left
        if (broadcast_now && head_slot == s) window_reg[s] <= 1'b1;
        else if (settle_reg[s*2+:2] == 2'd2 && !slot_busy[s]) window_reg[s] <= 1'b0;

        // INVALs of the core in flight when its FENCE or ORDER is accepted
        if (complete[s] && inval_reg[s]) earlier_reg[s] <= 1'b0;
        else if (accepted[s/2] && !op_inval[s/2] && inval_reg[s]) earlier_reg[s] <= 1'b1;
      end

      for (int c = 0; c < NCORES; c++) begin
        if (accepted[c] && !op_inval[c]) begin
          waiting_reg[c] <= 1'b1;
          order_model_reg[c] <= op_order[c];
        end else if (done_taken[c]) begin
          waiting_reg[c] <= 1'b0;
          order_model_reg[c] <= 1'b0;
        end
      end

      queue_count_reg <= queue_count_next;
    end
    queue_slot_reg   <= queue_slot_next;
    queue_filter_reg <= queue_filter_next;
  end

  // nothing ready or done in reset
  always_ff @(posedge clk) begin
    if (rst) begin
      assert (s_fence_ready == '0);
      assert (s_fence_done_valid == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      // ready: a free slot, no FENCE or ORDER waiting, no hold, nothing older waiting for
      // its broadcast; the operation offered is not a term
      for (int c = 0; c < NCORES; c++) begin
        assert (s_fence_ready[c] == (!core_full[c] && !waiting_reg[c] && !hold &&
            queue_count_reg <= 1 && !dq_valid_reg));
      end

      // at most two slots and one FENCE or ORDER waiting per core
      assert ((takes_slot & core_full) == '0);
      assert ((accepted & waiting_reg) == '0);
      assert ((s_fence_ready & waiting_reg) == '0);

      // no operation taken under a progress hold
      if (hold) assert (s_fence_ready == '0);

      // done only for a waiting FENCE or ORDER (never for an INVAL), and only once every
      // INVAL of its core accepted before it is complete, and a FENCE itself is complete
      assert ((s_fence_done_valid & ~waiting_reg) == '0);
      assert ((s_fence_done_valid & core_earlier) == '0);
      assert ((s_fence_done_valid & ~order_model_reg & ~core_fence_complete) == '0);

      // and raised in the cycle in which that holds
      assert ((waiting_reg & ~core_earlier & (order_model_reg | core_fence_complete) &
          ~s_fence_done_valid) == '0);

      // every FENCE and INVAL broadcast once, in acceptance order, one a cycle, never an ORDER
      assert (flush_fence_valid == broadcast_now);
      if (broadcast_now) assert (flush_fence == head_filter);
      if (broadcast_now) assert (flush_slot == SLOTS'(1) << head_slot);
      assert (!queue_overflow);

      // completion two or more cycles after the broadcast, with the slot's own drain seen low
      // from the settled age on, no marked a/d write out and no work left
      for (int s = 0; s < SLOTS; s++) begin
        if (complete[s]) begin
          assert (inval_reg[s] || (fence_model_reg[s] && !fence_complete_reg[s]));
          assert (broadcast_reg[s] && settle_reg[s*2+:2] == 2'd2);
          assert (drain_seen_reg[s] || drain_low[s]);
          assert (!walk_write_wait);
          assert (!slot_busy[s]);
        end
      end

      // each acceptance of a FENCE or INVAL is one fence event, an ORDER none
      assert (stat_fence == takes_slot);

      // fill check window, whatever held responses or a/d writes the slot still waits for
      for (int s = 0; s < SLOTS; s++) begin
        assert (fence_active[s] == ((broadcast_now && head_slot == s) || window_reg[s]));
      end
    end
  end

  // done stays up until taken
  logic [NCORES-1:0] done_held_reg;

  always_ff @(posedge clk) begin
    if (rst) done_held_reg <= '0;
    else done_held_reg <= s_fence_done_valid & ~s_fence_done_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst) assert ((done_held_reg & ~s_fence_done_valid) == '0);
  end

  // induction strengthening: the unit's slot registers against the model
  logic [SLOTS-1:0] in_queue;

  always_comb begin
    in_queue = '0;
    for (int i = 1; i < QDEPTH; i++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i < queue_count_reg && queue_slot_reg[i*SLOT_W+:SLOT_W] == s) in_queue[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert ((inval_reg & fence_model_reg) == '0);
      assert ((fence_complete_reg & ~fence_model_reg) == '0);
      assert ((earlier_reg & ~inval_reg) == '0);
      assert (order_reg == (waiting_reg & order_model_reg));
      assert (queue_count_reg <= QDEPTH);
      for (int c = 0; c < NCORES; c++) begin
        // a FENCE is the core's waiter, and only INVALs sent before it share the core
        assert ((fence_model_reg[c*2] || fence_model_reg[c*2+1]) ==
            (waiting_reg[c] && !order_model_reg[c]));
        assert (!(fence_model_reg[c*2] && fence_model_reg[c*2+1]));
        for (int k = 0; k < 2; k++) begin
          if (waiting_reg[c] && inval_reg[c*2+k]) assert (earlier_reg[c*2+k]);
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert ((state_reg[s*2+:2] == 2'd0) == !occupied[s]);
        assert ((state_reg[s*2+:2] == 2'd3) == fence_complete_reg[s]);
        assert ((state_reg[s*2+:2] == 2'd1) == in_queue[s]);
        if (occupied[s]) assert (fence_reg[s] == fence_model_reg[s]);
        if (in_queue[s]) assert (!broadcast_reg[s]);
        if (state_reg[s*2+:2] == 2'd2) begin
          if (broadcast_reg[s]) begin
            assert (age_reg[s*2+:2] == settle_reg[s*2+:2]);
            assert (drained_reg[s] == drain_seen_reg[s]);
            assert (checked_reg[s] == !window_reg[s]);
            assert (!(broadcast_now && head_slot == s));
          end else begin
            assert (broadcast_now && head_slot == s);
            assert (age_reg[s*2+:2] == 2'd0);
            assert (!drained_reg[s]);
            assert (!checked_reg[s]);
          end
        end
        if (window_reg[s]) assert (state_reg[s*2+:2] == 2'd2 && broadcast_reg[s]);
        if (state_reg[s*2+:2] == 2'd3) assert (broadcast_reg[s]);
      end
      for (int i = 0; i < QDEPTH; i++) begin
        if (i < queue_count_reg) begin
          assert (queue_slot_reg[i*SLOT_W+:SLOT_W] < SLOTS);
          for (int s = 0; s < SLOTS; s++) begin
            if (queue_slot_reg[i*SLOT_W+:SLOT_W] == s) begin
              assert (occupied[s]);
              if (i >= 1)
                assert (filter_reg[s*FENCE_W+:FENCE_W] == queue_filter_reg[i*FENCE_W+:FENCE_W]);
            end
          end
          if (i >= 1) begin
            // acceptances of one cycle, lowest core first
            assert (queue_slot_reg[i*SLOT_W+:SLOT_W] / 2 > queue_slot_reg[(i-1)*SLOT_W+:SLOT_W] / 2);
          end
        end
      end
    end
  end

`else
  // One core, chosen freely, sends only batches: an INVAL, an INVAL as soon as the port
  // takes it, then an ORDER as soon as the port takes it. Type and filters are free.
  (* anyconst *) logic [$clog2(NCORES)-1:0] watch;
  logic [1:0] batch_step_reg;
  logic [AGE_W-1:0] batch_age_reg;
  logic order_open_reg;

  always_comb assume (watch < NCORES);

  logic watch_valid;
  logic [1:0] watch_op;
  logic watch_accepted;
  logic watch_done_valid;
  logic watch_done_taken;

  always_comb begin
    watch_valid = 1'b0;
    watch_op = '0;
    watch_accepted = 1'b0;
    watch_done_valid = 1'b0;
    watch_done_taken = 1'b0;
    for (int c = 0; c < NCORES; c++) begin
      if (watch == c) begin
        watch_valid = s_fence_valid[c];
        watch_op = s_fence_op[c*2+:2];
        watch_accepted = accepted[c];
        watch_done_valid = s_fence_done_valid[c];
        watch_done_taken = done_taken[c];
      end
    end
  end

  // the FENCE deadline proof leaves both cores free
`ifdef GCR_SDN_DEADLINE
`ifndef GCR_SDN_BATCH
`define GCR_SDN_FREE_CORES
`endif
`endif
`ifndef GCR_SDN_FREE_CORES
  always_comb begin
    if (!rst) begin
      case (batch_step_reg)
        2'd0: assume (!watch_valid || watch_op == `GCR_FOP_INVAL);
        2'd1: assume (watch_valid && watch_op == `GCR_FOP_INVAL);
        2'd2: assume (watch_valid && watch_op == `GCR_FOP_ORDER);
        default: assume (!watch_valid);
      endcase
    end
  end
`endif

  // cycles from the first INVAL's acceptance to the ORDER's done
  always_ff @(posedge clk) begin
    if (rst) begin
      batch_step_reg <= 2'd0;
      batch_age_reg  <= '0;
      order_open_reg <= 1'b0;
    end else begin
      if (watch_accepted) begin
        batch_step_reg <= batch_step_reg + 2'd1;
      end else if (batch_step_reg == 2'd3 && watch_done_taken) begin
        batch_step_reg <= 2'd0;
      end
      if (batch_step_reg == 2'd0 && watch_accepted) begin
        batch_age_reg  <= '0;
        order_open_reg <= 1'b1;
      end else if (order_open_reg && watch_done_valid) begin
        order_open_reg <= 1'b0;
      end else if (order_open_reg && batch_age_reg != '1) begin
        batch_age_reg <= batch_age_reg + 1'b1;
      end
    end
  end

  // a FENCE of any core, cycles from its acceptance to its done
  logic [NCORES-1:0] fence_open_reg;
  logic [NCORES*AGE_W-1:0] fence_age_reg;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCORES; c++) begin
      if (rst) begin
        fence_open_reg[c] <= 1'b0;
      end else if (accepted[c]) begin
        fence_open_reg[c] <= !op_order[c] && !op_inval[c];
      end else if (s_fence_done_valid[c]) begin
        fence_open_reg[c] <= 1'b0;
      end
      if (rst || accepted[c]) fence_age_reg[c*AGE_W+:AGE_W] <= '0;
      else if (fence_open_reg[c] && fence_age_reg[c*AGE_W+:AGE_W] != '1)
        fence_age_reg[c*AGE_W+:AGE_W] <= fence_age_reg[c*AGE_W+:AGE_W] + 1'b1;
    end
  end

  // each job checks one bound, because the solver slows sharply past either
  always_ff @(posedge clk) begin
    if (!rst) begin
`ifdef GCR_SDN_BATCH
`ifdef GCR_SDN_DEADLINE
      if (order_open_reg) assert (batch_age_reg < AGE_W'(BATCH_DEADLINE_BOUND));
`else
      if (order_open_reg) assert (batch_age_reg < AGE_W'(BATCH_BOUND));
`endif
`elsif GCR_SDN_DEADLINE
      for (int c = 0; c < NCORES; c++) begin
        if (fence_open_reg[c]) assert (fence_age_reg[c*AGE_W+:AGE_W] < AGE_W'(FENCE_BOUND));
      end
`else
      for (int c = 0; c < NCORES; c++) begin
        if (fence_open_reg[c]) assert (fence_age_reg[c*AGE_W+:AGE_W] < AGE_W'(DONE_BOUND));
      end
`endif
    end
  end

`ifdef GCR_SDN_DEADLINE
  // Every slot counts the cycles since its broadcast, and every piece of its work is given a
  // deadline that falls by at least one a cycle: its place in the generation order behind
  // the last probe of the busiest bank, a staged probe, a queue place, scan reads left and
  // S2. Each deadline leaves room to complete by SLOT_BOUND.
  localparam int BANKS = `GCR_NBANKS;
  localparam int LEFT_W = SET_W + 1;
  localparam int SINCE_W = $clog2(SLOT_BOUND + 3) + 1;
  localparam int ORDER_DEPTH = 1 << SLOT_W;
  localparam int NUM_W = SINCE_W + 2;

  typedef logic [NUM_W-1:0] num_t;

  wire [FENCE_W-1:0] slot_filter[SLOTS];
  logic [SLOTS-1:0] idle;
  logic [SLOTS-1:0] queued;
  logic [SLOTS-1:0] running;
  logic [SLOTS-1:0] finished;
  logic [SLOTS-1:0] probe_slot;
  logic [SLOTS-1:0] scan_slot;
  num_t domains[SLOTS];

  for (genvar g = 0; g < SLOTS; g++) begin : g_slot_state
    wire [FENCE_W-1:0] filter = filter_reg[g*FENCE_W+:FENCE_W];

    assign slot_filter[g] = filter;
    assign idle[g] = state_reg[g*2+:2] == 2'd0;
    assign queued[g] = state_reg[g*2+:2] == 2'd1;
    assign running[g] = state_reg[g*2+:2] == 2'd2;
    assign finished[g] = state_reg[g*2+:2] == 2'd3;
    assign probe_slot[g] = filter[`GCR_FENCE_AV] &&
        (filter[`GCR_FENCE_TYPE] != `GCR_FENCE_GVMA || filter[`GCR_FENCE_VMV]);
    assign scan_slot[g] = !filter[`GCR_FENCE_AV] && ((filter[`GCR_FENCE_TYPE] == `GCR_FENCE_VVMA) ||
        (filter[`GCR_FENCE_TYPE] == `GCR_FENCE_SFENCE && filter[`GCR_FENCE_ASV]) ||
        (filter[`GCR_FENCE_TYPE] == `GCR_FENCE_GVMA && filter[`GCR_FENCE_VMV]));

    // domains a probe slot can place, whatever the keys
    assign domains[g] = !filter[`GCR_FENCE_DONLY] ? num_t'(NDOMAINS) :
        (filter[`GCR_FENCE_DOM] < NDOMAINS) ? num_t'(1) : num_t'(0);
  end

  wire [NUM_W-1:0] new_domains = !new_filter[`GCR_FENCE_DONLY] ? num_t'(NDOMAINS) :
      (new_filter[`GCR_FENCE_DOM] < NDOMAINS) ? num_t'(1) : num_t'(0);

  // cycles since the broadcast, saturating
  logic [SINCE_W-1:0] since_reg[SLOTS];
  num_t since[SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst || pick[s] || idle[s]) since_reg[s] <= '0;
      else if (since_reg[s] != '1) since_reg[s] <= since_reg[s] + 1'b1;
    end
  end

  always_comb for (int s = 0; s < SLOTS; s++) since[s] = num_t'(since_reg[s]);

  // scan reads left per slot and bank
  logic [LEFT_W-1:0] left_reads[SLOTS][BANKS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BANKS; b++) left_reads[s][b] = left[(s*BANKS+b)*LEFT_W+:LEFT_W];
    end
  end

  // bank queues: position of each entry, and the cycles until the last probe of the bank
  // pops, the current one counted
  logic [BANKS-1:0] has_scan;
  logic [BANKS-1:0] turn_scan;
  logic [2:0] count[BANKS];
  logic [1:0] position[BANKS][4];
  logic [SLOT_W-1:0] entry_slot[BANKS][4];
  num_t stage_deadline[BANKS];
  num_t frontier[BANKS];
  num_t frontier_max;

  always_comb begin
    frontier_max = num_t'(3);
    for (int b = 0; b < BANKS; b++) begin
      has_scan[b] = 1'b0;
      for (int s = 0; s < SLOTS; s++) if (left_reads[s][b] != '0) has_scan[b] = 1'b1;
      count[b] = bank_count[b*3+:3];
      turn_scan[b] = bank_turn[b] && has_scan[b];
      for (int e = 0; e < 4; e++) begin
        position[b][e] = 2'(e) - bank_head[b*2+:2];
        entry_slot[b][e] = bank_slots[(b*4+e)*SLOT_W+:SLOT_W];
      end

      // a staged probe pops two cycles after the last one queued, or within three cycles
      // into an empty queue
      if (count[b] != '0) stage_deadline[b] = 2 * num_t'(count[b]) + 1 + num_t'(turn_scan[b]);
      else stage_deadline[b] = 2 + num_t'(bank_turn[b] && !has_scan[b]);

      if (stage_valid && stage_bank == b) frontier[b] = stage_deadline[b];
      else if (count[b] != '0) frontier[b] = 2 * num_t'(count[b]) - 1 + num_t'(turn_scan[b]);
      else frontier[b] = '0;
      if (frontier[b] > frontier_max) frontier_max = frontier[b];
    end
  end

  // generation: issues left up to the end of each pending slot, in order
  logic [SLOT_W:0] order_count;
  logic [SLOT_W-1:0] order_index[ORDER_DEPTH];
  logic [SLOTS-1:0] in_order;
  num_t gen_issues;
  num_t gen_work[SLOTS];

  always_comb begin
    num_t total;
    order_count = order_tail - order_head;
    gen_issues = '0;
    if (gen_active) for (int d = 0; d < NDOMAINS; d++) gen_issues += num_t'(gen_left[d]);
    total = gen_issues;
    in_order = '0;
    for (int s = 0; s < SLOTS; s++) gen_work[s] = '0;
    if (gen_active) gen_work[gen_slot] = total;
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      order_index[i] = order_slots[SLOT_W'(order_head[SLOT_W-1:0] + SLOT_W'(i))*SLOT_W+:SLOT_W];
      if (i < order_count) begin
        total += domains[order_index[i]];
        gen_work[order_index[i]] = total;
        in_order[order_index[i]] = 1'b1;
      end
    end
    if (new_valid) gen_work[new_slot] = total + new_domains;
  end

  // Cycles until a new scan can first read a bank: none while a scan runs, otherwise the
  // earliest that a slot can free, take a new operation and start its pass. Generation work
  // up to that cycle is charged one cycle a probe instead of two.
  num_t scan_wait;
  num_t discount[SLOTS];

  always_comb begin
    logic scanning;
    num_t work_left;
    num_t reuse;
    num_t cheap;
    scanning = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BANKS; b++) if (left_reads[s][b] != '0) scanning = 1'b1;
    end
    scan_wait = num_t'(31);
    for (int s = 0; s < SLOTS; s++) begin
      // least cycles to completion, from the settling age and each kind of work left
      work_left = running[s] && since[s] < 2 ? num_t'(2) - since[s] : '0;
      for (int b = 0; b < BANKS; b++) begin
        if (s2_slots[b*SLOTS+s] && work_left < 1) work_left = 1;
        for (int e = 0; e < 4; e++) begin
          if (bank_valid[b*4+e] && entry_slot[b][e] == s && work_left < 2) work_left = 2;
        end
      end
      if (stage_valid && stage_slot == s && work_left < 3) work_left = 3;
      if (gen_active && gen_slot == s && work_left < 4) work_left = 4;
      if (gen_pending[s] && work_left < 1) work_left = 1;

      if (idle[s] || queued[s]) reuse = 1;
      else if (finished[s]) reuse = 2;
      else reuse = work_left + 2;
      if (reuse < scan_wait) scan_wait = reuse;
    end
    if (scanning) scan_wait = '0;

    cheap = scan_wait > 1 ? scan_wait - 1 : '0;
    for (int s = 0; s < SLOTS; s++) discount[s] = gen_work[s] < cheap ? gen_work[s] : cheap;
  end

  // probes of each slot not yet popped
  num_t probes_out[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      probes_out[s] = '0;
      if (gen_pending[s]) probes_out[s] += domains[s];
      if (gen_active && gen_slot == s) probes_out[s] += gen_issues;
      if (stage_valid && stage_slot == s) probes_out[s] += 1;
      for (int b = 0; b < BANKS; b++) begin
        for (int e = 0; e < 4; e++) begin
          if (bank_valid[b*4+e] && entry_slot[b][e] == s) probes_out[s] += 1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      // slot states
      assert (bank_waits == '0);
      assert ($countones(queued) <= NCORES - 1);
      for (int s = 0; s < SLOTS; s++) begin
        if (!running[s]) assert (!slot_busy[s] && !(new_valid && new_slot == s));
        if (finished[s]) assert (fence_reg[s]);
        if (running[s]) assert (age_reg[s*2+:2] == (since[s] < 2 ? 2'(since[s]) : 2'd2));
        if (running[s] && since[s] == '0) begin
          if (probe_slot[s]) assert (new_valid && new_slot == s);
          for (int b = 0; b < BANKS; b++) begin
            assert (left_reads[s][b] == (scan_slot[s] ? LEFT_W'(1 << SET_W) : '0));
          end
        end
        assert (probes_out[s] <= domains[s]);
        if (probes_out[s] != '0) assert (probe_slot[s]);
        for (int b = 0; b < BANKS; b++) begin
          assert (left_reads[s][b] <= LEFT_W'(1 << SET_W));
          if (left_reads[s][b] != '0) assert (running[s] && scan_slot[s]);
          if (s2_slots[b*SLOTS+s]) assert (running[s]);
        end
      end

      // generation: the pending slots are those in the order queue and the newest
      assert (order_count <= SLOTS);
      assert (gen_pending == (in_order | (new_valid ? SLOTS'(1) << new_slot : '0)));
      if (new_valid) begin
        assert (since[new_slot] == '0);
        assert (!in_order[new_slot]);
        assert (new_filter == slot_filter[new_slot]);
      end
      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (i < order_count) begin
          for (int j = 0; j < i; j++) assert (order_index[i] != order_index[j]);
          assert (domains[order_index[i]] != '0);
        end
      end
      if (gen_active) begin
        assert (running[gen_slot]);
        assert (!gen_pending[gen_slot]);
        assert (gen_left != '0);
        assert (gen_domain < NDOMAINS);
        for (int d = 0; d < NDOMAINS; d++) begin
          if (gen_left[d]) assert (gen_domain <= d);
          if (gen_domain == d) assert (gen_left[d]);
        end
      end
      if (stage_valid) begin
        assert (running[stage_slot]);
        assert (count[stage_bank] <= 3);
      end

      // bank queues
      for (int b = 0; b < BANKS; b++) begin
        assert (count[b] <= 4);
        assert (bank_tail[b*2+:2] == 2'(bank_head[b*2+:2] + count[b]));
        for (int e = 0; e < 4; e++) assert (bank_valid[b*4+e] == (position[b][e] < count[b]));
      end

      // deadlines: each piece of a slot's work ends in time for completion by SLOT_BOUND
      for (int s = 0; s < SLOTS; s++) begin
        if (running[s]) assert (since[s] <= SLOT_BOUND);
        if (gen_pending[s] || (gen_active && gen_slot == s)) begin
          assert (since[s] + frontier_max + 2 * gen_work[s] + 2 * num_t'(!gen_active) + 1 <=
              SLOT_BOUND + discount[s]);
        end
        if (stage_valid && stage_slot == s) begin
          assert (since[s] + stage_deadline[stage_bank] + 1 <= SLOT_BOUND);
        end
        for (int b = 0; b < BANKS; b++) begin
          for (int e = 0; e < 4; e++) begin
            if (bank_valid[b*4+e] && entry_slot[b][e] == s) begin
              assert (since[s] + 2 * num_t'(position[b][e]) + num_t'(turn_scan[b]) + 2 <= SLOT_BOUND);
            end
          end
          if (left_reads[s][b] != '0) begin
            assert (since[s] + 2 * num_t'(left_reads[s][b]) + 1 <= SLOT_BOUND + num_t'(bank_turn[b]));
          end
          if (s2_slots[b*SLOTS+s]) assert (since[s] + 1 <= SLOT_BOUND);
        end
      end

      // the FENCE of a core against its slot and the INVAL broadcast before it
      for (int c = 0; c < NCORES; c++) begin
        assert (!(fence_reg[c*2] && !idle[c*2] && fence_reg[c*2+1] && !idle[c*2+1]));
        for (int k = 0; k < 2; k++) begin
          if (fence_reg[c*2+k] && !idle[c*2+k]) begin
            assert (!order_reg[c]);
            assert (fence_open_reg[c] || finished[c*2+k]);
            if (fence_open_reg[c]) begin
              if (queued[c*2+k]) assert (fence_age_reg[c*AGE_W+:AGE_W] == '0);
              else assert (num_t'(fence_age_reg[c*AGE_W+:AGE_W]) <= since[c*2+k] + NCORES - 1);
              if (finished[c*2+k]) assert (since[c*2+k] <= SLOT_BOUND + 1);
            end
            if (!idle[c*2+1-k]) begin
              assert (running[c*2+1-k] && !fence_reg[c*2+1-k]);
              if (!queued[c*2+k]) assert (since[c*2+1-k] > since[c*2+k]);
            end
          end
        end
        if (fence_open_reg[c]) begin
          assert ((fence_reg[c*2] && !idle[c*2]) || (fence_reg[c*2+1] && !idle[c*2+1]));
        end
      end
    end
  end

`ifdef GCR_SDN_BATCH
  // batch of the watched core: INVAL in its slot 0, INVAL in its slot 1, then the ORDER
  logic [1:0] free_age_reg;
  logic [1:0] watch_state[2];
  logic [1:0] watch_fence;
  num_t watch_since[2];
  logic watch_order;
  num_t batch_age;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      watch_state[k] = '0;
      watch_fence[k] = 1'b0;
      watch_since[k] = '0;
    end
    watch_order = 1'b0;
    for (int c = 0; c < NCORES; c++) begin
      if (watch == c) begin
        for (int k = 0; k < 2; k++) begin
          watch_state[k] = state_reg[(c*2+k)*2+:2];
          watch_fence[k] = fence_reg[c*2+k];
          watch_since[k] = since[c*2+k];
        end
        watch_order = order_reg[c];
      end
    end
    batch_age = num_t'(batch_age_reg);
  end

  wire watch_free = watch_state[0] == 2'd0 || watch_state[1] == 2'd0;
  wire any_queued = queued != '0;

  // cycles in which a slot of the watched core has been free while its ORDER waits for the port
  always_ff @(posedge clk) begin
    if (rst || batch_step_reg != 2'd2 || !watch_free) free_age_reg <= '0;
    else if (free_age_reg != '1) free_age_reg <= free_age_reg + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (watch_fence == '0);
      case (batch_step_reg)
        // idle between batches
        2'd0: begin
          assert (watch_state[0] == 2'd0 && watch_state[1] == 2'd0 && !watch_order);
          assert (!order_open_reg);
        end

        // first INVAL taken, second offered
        2'd1: begin
          assert (watch_state[0] == 2'd1 || watch_state[0] == 2'd2);
          assert (watch_state[1] == 2'd0 && !watch_order);
          assert (order_open_reg && batch_age <= NCORES);
          if (batch_age >= 1) assert (!any_queued);
          if (batch_age >= 2) assert (!dq_valid_reg);
          if (watch_state[0] == 2'd1) assert (batch_age == '0);
          if (watch_state[0] == 2'd2) begin
            assert (batch_age <= watch_since[0] + NCORES - 1);
            assert (watch_since[0] <= batch_age);
          end
        end

        // both INVALs taken, ORDER offered
        2'd2: begin
          assert (watch_state[0] != 2'd1 && watch_state[0] != 2'd3 && watch_state[1] != 2'd3);
          assert (!watch_order && order_open_reg);
          if (watch_state[0] == 2'd2) assert (batch_age <= watch_since[0] + NCORES - 1);
          if (watch_state[1] == 2'd1) assert (batch_age <= NCORES + 1);
          if (watch_state[1] == 2'd2) assert (batch_age <= watch_since[1] + 2 * NCORES);
          assert (free_age_reg <= 2);
          if (free_age_reg >= 1) assert (!any_queued);
          if (free_age_reg >= 2) assert (!dq_valid_reg);
          if (watch_free) assert (batch_age <= SLOT_BOUND + NCORES + free_age_reg);
        end

        // ORDER taken
        default: begin
          assert (watch_state[0] != 2'd1 && watch_state[0] != 2'd3);
          assert (watch_state[1] != 2'd1 && watch_state[1] != 2'd3);
          assert (watch_order || !order_open_reg);
          if (watch_state[0] == 2'd2) assert (batch_age <= watch_since[0] + NCORES - 1);
          if (watch_state[1] == 2'd2) assert (batch_age <= watch_since[1] + 2 * NCORES);
        end
      endcase
    end
  end
`endif
`endif
`endif

endmodule

bind gcr_sdn gcr_sdn_prop #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS),
    .SET_W   (SET_W)
) u_gcr_sdn_prop (
    .clk               (clk),
    .rst               (rst),
    .s_fence_valid     (s_fence_valid),
    .s_fence_ready     (s_fence_ready),
    .s_fence_op        (s_fence_op),
    .s_fence_done_valid(s_fence_done_valid),
    .s_fence_done_ready(s_fence_done_ready),
    .fence_hold        (fence_hold),
    .walk_hold         (walk_hold),
    .walk_write_wait   (walk_write_wait),
    .fence_drain       (fence_drain),
    .mop_starve        (mop_starve),
    .flush_fence_valid (flush_fence_valid),
    .flush_fence       (flush_fence),
    .flush_slot        (flush_slot),
    .stat_fence        (stat_fence),
    .port_filters      (port_filters),
    .state_reg         (state_reg),
    .fence_reg         (fence_reg),
    .filter_reg        (filter_reg),
    .age_reg           (age_reg),
    .drained_reg       (drained_reg),
    .order_reg         (order_reg),
    .dq_valid_reg      (dq_valid_reg),
    .slot_busy         (slot_busy),
    .complete          (complete),
    .checked_reg       (checked_reg),
    .fence_active      (fence_active)
`ifdef GCR_SDN_DEADLINE
    ,
    .pick              (pick),
    .s2_slots          (mop_busy),
    .gen_pending       (u_ops.gen_pending_reg),
    .gen_active        (u_ops.gen_active_reg),
    .gen_slot          (u_ops.gen_slot_reg),
    .gen_left          (u_ops.gen_left_reg),
    .gen_domain        (u_ops.gen_domain_reg),
    .stage_valid       (u_ops.stage_valid_reg),
    .stage_bank        (u_ops.stage_bank_reg),
    .stage_slot        (u_ops.stage_slot_reg),
    .new_valid         (u_ops.new_valid_reg),
    .new_slot          (u_ops.new_slot_reg),
    .new_filter        (u_ops.new_filter_reg),
    .order_slots       ({u_ops.order_reg[3], u_ops.order_reg[2], u_ops.order_reg[1], u_ops.order_reg[0]}),
    .order_head        (u_ops.order_head_reg),
    .order_tail        (u_ops.order_tail_reg),
    .left              (u_ops.left_reg),
    .bank_valid        ({u_ops.g_bank[3].valid_reg, u_ops.g_bank[2].valid_reg,
                         u_ops.g_bank[1].valid_reg, u_ops.g_bank[0].valid_reg}),
    .bank_slots        ({u_ops.g_bank[3].slot_reg[3], u_ops.g_bank[3].slot_reg[2],
                         u_ops.g_bank[3].slot_reg[1], u_ops.g_bank[3].slot_reg[0],
                         u_ops.g_bank[2].slot_reg[3], u_ops.g_bank[2].slot_reg[2],
                         u_ops.g_bank[2].slot_reg[1], u_ops.g_bank[2].slot_reg[0],
                         u_ops.g_bank[1].slot_reg[3], u_ops.g_bank[1].slot_reg[2],
                         u_ops.g_bank[1].slot_reg[1], u_ops.g_bank[1].slot_reg[0],
                         u_ops.g_bank[0].slot_reg[3], u_ops.g_bank[0].slot_reg[2],
                         u_ops.g_bank[0].slot_reg[1], u_ops.g_bank[0].slot_reg[0]}),
    .bank_head         ({u_ops.g_bank[3].head_reg, u_ops.g_bank[2].head_reg,
                         u_ops.g_bank[1].head_reg, u_ops.g_bank[0].head_reg}),
    .bank_tail         ({u_ops.g_bank[3].tail_reg, u_ops.g_bank[2].tail_reg,
                         u_ops.g_bank[1].tail_reg, u_ops.g_bank[0].tail_reg}),
    .bank_count        ({u_ops.g_bank[3].count_reg, u_ops.g_bank[2].count_reg,
                         u_ops.g_bank[1].count_reg, u_ops.g_bank[0].count_reg}),
    .bank_turn         ({u_ops.g_bank[3].turn_reg, u_ops.g_bank[2].turn_reg,
                         u_ops.g_bank[1].turn_reg, u_ops.g_bank[0].turn_reg}),
    .bank_waits        ({u_ops.g_bank[3].scan_wait_reg || u_ops.g_bank[3].probe_wait_reg,
                         u_ops.g_bank[2].scan_wait_reg || u_ops.g_bank[2].probe_wait_reg,
                         u_ops.g_bank[1].scan_wait_reg || u_ops.g_bank[1].probe_wait_reg,
                         u_ops.g_bank[0].scan_wait_reg || u_ops.g_bank[0].probe_wait_reg})
`endif
);

`ifdef GCR_SDN_BOUND
// Steady traffic for the completion bounds. Banks take every op at once and hold its slots
// in s2 for one cycle, as with no fill in flight and room in the output queue, no L1 holds
// a response, no a/d write is out and no progress hold is raised. The address, ASID and
// VMID do not change the time to done, so they are tied to zero. Tied inputs are constants
// rather than assumptions, which keeps them out of the solver.
module gcr_fv_sdn_bound #(
    parameter int NCORES = 2,
    parameter int NDOMAINS = 2,
    parameter int SET_W = 2
) (
    input logic clk,
    input logic rst,

    input  logic [           NCORES-1:0] s_fence_valid,
    output logic [           NCORES-1:0] s_fence_ready,
    input  logic [         NCORES*2-1:0] s_fence_type,
    input  logic [         NCORES*2-1:0] s_fence_op,
    input  logic [           NCORES-1:0] s_fence_addr_valid,
    input  logic [           NCORES-1:0] s_fence_asid_valid,
    input  logic [           NCORES-1:0] s_fence_vmid_valid,
    input  logic [NCORES*`GCR_DOM_W-1:0] s_fence_domain,
    input  logic [           NCORES-1:0] s_fence_domain_only,
    output logic [           NCORES-1:0] s_fence_done_valid,
    input  logic [           NCORES-1:0] s_fence_done_ready,

    input  logic                  dflush_valid,
    output logic                  dflush_ready,
    input  logic [  NDOMAINS-1:0] dflush_domains,
    input  logic                  switch_valid,
    output logic                  switch_ready,
    input  logic [`GCR_DOM_W-1:0] switch_domain,
    input  logic [  NDOMAINS-1:0] key_valid,

    input logic [   `GCR_BANK_W-1:0] lane_bank,
    input logic [`GCR_SET_W_MAX-1:0] lane_set
);

  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  logic [`GCR_NBANKS-1:0] mop_valid;
  logic [`GCR_NBANKS*SLOTS-1:0] mop_slots;
  logic [`GCR_NBANKS*SLOTS-1:0] s2_slots_reg;

  always_ff @(posedge clk) begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      if (rst) s2_slots_reg[b*SLOTS+:SLOTS] <= '0;
      else s2_slots_reg[b*SLOTS+:SLOTS] <= mop_valid[b] ? mop_slots[b*SLOTS+:SLOTS] : '0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  gcr_sdn #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS),
      .SET_W   (SET_W)
  ) u_sdn (
      .clk                (clk),
      .rst                (rst),
      .s_fence_valid      (s_fence_valid),
      .s_fence_ready      (s_fence_ready),
      .s_fence_type       (s_fence_type),
      .s_fence_op         (s_fence_op),
      .s_fence_addr       ('0),
      .s_fence_addr_valid (s_fence_addr_valid),
      .s_fence_asid       ('0),
      .s_fence_asid_valid (s_fence_asid_valid),
      .s_fence_vmid       ('0),
      .s_fence_vmid_valid (s_fence_vmid_valid),
      .s_fence_domain     (s_fence_domain),
      .s_fence_domain_only(s_fence_domain_only),
      .s_fence_done_valid (s_fence_done_valid),
      .s_fence_done_ready (s_fence_done_ready),
      .fence_hold         ('0),
      .walk_hold          (1'b0),
      .fence_drain        ('0),
      .walk_write_wait    (1'b0),
      .dflush_valid       (dflush_valid),
      .dflush_ready       (dflush_ready),
      .dflush_domains     (dflush_domains),
      .switch_valid       (switch_valid),
      .switch_ready       (switch_ready),
      .switch_domain      (switch_domain),
      .key_valid          (key_valid),
      .lane_vpn           (),
      .lane_virt          (),
      .lane_vmid          (),
      .lane_domain        (),
      .lane_bank          (lane_bank),
      .lane_set           (lane_set),
      .flush_fence_valid  (),
      .flush_fence        (),
      .flush_slot         (),
      .flush_domain_valid (),
      .flush_domains      (),
      .mop_valid          (mop_valid),
      .mop_ready          ('1),
      .mop_set            (),
      .mop_slots          (mop_slots),
      .mop_busy           (s2_slots_reg),
      .mop_starve         ('0),
      .fence_filters      (),
      .fence_active       (),
      .lookup_block       (),
      .stat_fence         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
`endif
