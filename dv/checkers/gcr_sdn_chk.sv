`include "gcr_defs.vh"

module gcr_sdn_chk #(
    parameter int NCORES   = 8,
    parameter int NDOMAINS = 16,
    parameter int SET_W    = 6
) (
    input logic clk,
    input logic rst,

    // fence ports
    input logic [             NCORES-1:0] s_fence_valid,
    input logic [             NCORES-1:0] s_fence_ready,
    input logic [           NCORES*2-1:0] s_fence_type,
    input logic [           NCORES*2-1:0] s_fence_op,
    input logic [  NCORES*`GCR_VA_W-1:0] s_fence_addr,
    input logic [             NCORES-1:0] s_fence_addr_valid,
    input logic [NCORES*`GCR_ASID_W-1:0] s_fence_asid,
    input logic [             NCORES-1:0] s_fence_asid_valid,
    input logic [NCORES*`GCR_VMID_W-1:0] s_fence_vmid,
    input logic [             NCORES-1:0] s_fence_vmid_valid,
    input logic [ NCORES*`GCR_DOM_W-1:0] s_fence_domain,
    input logic [             NCORES-1:0] s_fence_domain_only,
    input logic [             NCORES-1:0] s_fence_done_valid,
    input logic [             NCORES-1:0] s_fence_done_ready,

    // holds and drain
    input logic [2*NCORES-1:0] fence_hold,
    input logic                walk_hold,
    input logic [`GCR_NBANKS-1:0] mop_starve,
    input logic [`GCR_NBANKS-1:0] mop_valid,
    input logic [`GCR_NBANKS-1:0] mop_ready,
    input logic [`GCR_NBANKS*SET_W-1:0] mop_set,
    input logic [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input logic [2*NCORES*NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain,
    input logic                walk_write_wait,

    // domain flushes
    input logic                  dflush_valid,
    input logic                  dflush_ready,
    input logic [  NDOMAINS-1:0] dflush_domains,
    input logic                  switch_valid,
    input logic                  switch_ready,
    input logic [`GCR_DOM_W-1:0] switch_domain,

    // broadcast, slots, the choice of each bank and events
    input logic                                            flush_fence_valid,
    input logic [                          `GCR_FENCE_W-1:0] flush_fence,
    input logic [             NCORES*`GCR_FENCE_SLOTS-1:0] flush_slot,
    input logic                                            flush_domain_valid,
    input logic [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    input logic [             NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input logic [             NCORES*`GCR_FENCE_SLOTS-1:0] slot_running,
    input logic [             NCORES*`GCR_FENCE_SLOTS-1:0] slot_busy,
    input logic [                           `GCR_NBANKS-1:0] mop_probe,
    input logic [                           `GCR_NBANKS-1:0] bank_probes,
    input logic [                           `GCR_NBANKS-1:0] bank_scans,
    input logic [                                NCORES-1:0] stat_fence
);

  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;
  localparam int FENCE_W = `GCR_FENCE_W;

  // model slot states
  localparam logic [1:0] M_IDLE = 2'd0;
  localparam logic [1:0] M_PENDING = 2'd1;
  localparam logic [1:0] M_RUN = 2'd2;
  localparam logic [1:0] M_SHOWN = 2'd3;

  logic [NCORES-1:0] op_order;
  logic [NCORES-1:0] op_inval;

  always_comb begin
    for (int c = 0; c < NCORES; c++) begin
      op_order[c] = s_fence_op[c*2+:2] == `GCR_FOP_ORDER;
      op_inval[c] = s_fence_op[c*2+:2] == `GCR_FOP_INVAL;
    end
  end

  wire [NCORES-1:0] accepted = s_fence_valid & s_fence_ready;
  wire [NCORES-1:0] takes_slot = accepted & ~op_order;
  wire [NCORES-1:0] done_taken = s_fence_done_valid & s_fence_done_ready;
  wire hold = (fence_hold != '0) || walk_hold || (mop_starve != '0);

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

  // Model of the slots from the port rules. An operation takes its core's lowest idle slot,
  // waits for its broadcast, runs until the completion rule holds, and then frees (INVAL)
  // or shows done until it is taken (FENCE). An ORDER waits without a slot. A running slot
  // checks fills until the cycle after its first cycle from the settled age with no probe
  // or scan read left, whatever held responses or a/d writes it still waits for.
  logic [1:0] m_state_reg[SLOTS];
  logic [1:0] m_age_reg[SLOTS];
  logic [SLOTS-1:0] m_fence_reg;
  logic [SLOTS-1:0] m_drained_reg;
  logic [SLOTS-1:0] m_checked_reg;
  logic [NCORES-1:0] m_order_reg;
  logic m_flush_reg;

  logic [SLOTS-1:0] m_idle;
  logic [SLOTS-1:0] m_pending;
  logic [SLOTS-1:0] m_run;
  logic [SLOTS-1:0] m_shown;
  logic [SLOTS-1:0] m_complete;
  logic [SLOTS-1:0] m_window;
  logic [SLOTS-1:0] m_alloc;
  logic [SLOTS-1:0] broadcast;
  logic [NCORES-1:0] m_free;
  logic [NCORES-1:0] m_waits;
  logic [NCORES-1:0] m_inval_busy;
  logic [NCORES-1:0] m_done;
  logic [NCORES-1:0] m_open;
  logic [FENCE_W-1:0] broadcast_filter;

  always_comb begin
    logic found;
    for (int s = 0; s < SLOTS; s++) begin
      m_idle[s] = m_state_reg[s] == M_IDLE;
      m_pending[s] = m_state_reg[s] == M_PENDING;
      m_run[s] = m_state_reg[s] == M_RUN;
      m_shown[s] = m_state_reg[s] == M_SHOWN;
      m_complete[s] = m_run[s] && m_age_reg[s] == 2'd2 && !slot_busy[s] &&
          (m_drained_reg[s] || drain_low[s]) && !walk_write_wait;
    end
    for (int c = 0; c < NCORES; c++) begin
      m_free[c] = m_idle[c*2] || m_idle[c*2+1];
      m_waits[c] = m_order_reg[c] || (m_fence_reg[c*2] && !m_idle[c*2]) ||
          (m_fence_reg[c*2+1] && !m_idle[c*2+1]);
      m_inval_busy[c] = (!m_fence_reg[c*2] && !m_idle[c*2]) ||
          (!m_fence_reg[c*2+1] && !m_idle[c*2+1]);
      m_done[c] = (m_shown[c*2] && m_idle[c*2+1]) || (m_shown[c*2+1] && m_idle[c*2]) ||
          (m_order_reg[c] && m_idle[c*2] && m_idle[c*2+1]);
      m_open[c] = m_free[c] && !m_waits[c];
      m_alloc[c*2] = takes_slot[c] && m_idle[c*2];
      m_alloc[c*2+1] = takes_slot[c] && !m_idle[c*2] && m_idle[c*2+1];
    end
    // the waiting slots were all accepted in one cycle, one per core, so the lowest goes first
    broadcast = '0;
    broadcast_filter = '0;
    found = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (flush_fence_valid && m_pending[s] && !found) begin
        broadcast[s] = 1'b1;
        broadcast_filter = fence_filters[s*FENCE_W+:FENCE_W];
        found = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      m_window[s] = broadcast[s] || (m_run[s] && !m_checked_reg[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) begin
        m_state_reg[s] <= M_IDLE;
        m_age_reg[s] <= 2'd0;
      end
      m_fence_reg <= '0;
      m_drained_reg <= '0;
      m_checked_reg <= '0;
      m_order_reg <= '0;
      m_flush_reg <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (m_alloc[s]) begin
          m_state_reg[s] <= M_PENDING;
          m_fence_reg[s] <= !op_inval[s/2];
        end else if (broadcast[s]) begin
          m_state_reg[s] <= M_RUN;
          m_age_reg[s] <= 2'd1;
          m_drained_reg[s] <= 1'b0;
        end else if (m_complete[s]) begin
          m_state_reg[s] <= m_fence_reg[s] ? M_SHOWN : M_IDLE;
        end else if (m_run[s]) begin
          if (m_age_reg[s] != 2'd2) m_age_reg[s] <= m_age_reg[s] + 2'd1;
          else if (drain_low[s]) m_drained_reg[s] <= 1'b1;
        end else if (m_shown[s] && done_taken[s/2]) begin
          m_state_reg[s] <= M_IDLE;
        end

        if (!m_run[s]) m_checked_reg[s] <= 1'b0;
        else if (m_age_reg[s] == 2'd2 && !slot_busy[s]) m_checked_reg[s] <= 1'b1;
      end
      m_order_reg <= (m_order_reg & ~done_taken) | (accepted & op_order);
      if (dflush_valid && dflush_ready) m_flush_reg <= 1'b1;
      else if (flush_domain_valid) m_flush_reg <= 1'b0;
    end
  end

  // fence request handshake, the environment's side
  for (genvar c = 0; c < NCORES; c++) begin : g_core
    assert property (@(posedge clk) disable iff (rst)
      s_fence_valid[c] && !s_fence_ready[c] |=> s_fence_valid[c] &&
        $stable(s_fence_type[c*2+:2]) && $stable(s_fence_op[c*2+:2]) &&
        $stable(s_fence_addr[c*`GCR_VA_W+:`GCR_VA_W]) &&
        $stable(s_fence_addr_valid[c]) && $stable(s_fence_asid[c*`GCR_ASID_W+:`GCR_ASID_W]) &&
        $stable(s_fence_asid_valid[c]) && $stable(s_fence_vmid[c*`GCR_VMID_W+:`GCR_VMID_W]) &&
        $stable(s_fence_vmid_valid[c]) && $stable(s_fence_domain[c*`GCR_DOM_W+:`GCR_DOM_W]) &&
        $stable(s_fence_domain_only[c]))
    else $error("sdn: core %0d fence request changed before it was taken", c);

    assert property (@(posedge clk) disable iff (rst)
      s_fence_done_valid[c] && !s_fence_done_ready[c] |=> s_fence_done_valid[c])
    else $error("sdn: core %0d done dropped before it was taken", c);
  end

  assert property (@(posedge clk) rst |-> s_fence_ready == '0 && s_fence_done_valid == '0 &&
      !dflush_ready)
  else $error("sdn: ready or done during reset");

  // acceptance: a free slot, nothing of the core waiting for done, and the same rule for
  // every operation, so ready cannot depend on the operation offered
  assert property (@(posedge clk) disable iff (rst) (s_fence_ready & ~m_free) == '0)
  else $error("sdn: fence port ready with both slots of the core busy");

  assert property (@(posedge clk) disable iff (rst) (s_fence_ready & m_waits) == '0)
  else $error("sdn: fence port ready while a FENCE or ORDER of the core waits for done");

  for (genvar c = 0; c < NCORES; c++) begin : g_ready
    for (genvar d = 0; d < NCORES; d++) begin : g_other
      if (d > c) begin : g_pair
        assert property (@(posedge clk) disable iff (rst)
          !rst && m_open[c] && m_open[d] |-> s_fence_ready[c] == s_fence_ready[d])
        else $error("sdn: cores %0d and %0d can both take a request but only one is ready", c, d);
      end
    end

    assert property (@(posedge clk) disable iff (rst)
      !rst && m_open[c] && !hold && m_pending == '0 && !m_flush_reg && !switch_valid |->
        s_fence_ready[c])
    else $error("sdn: core %0d fence port not ready with a slot free and nothing waiting", c);
  end

  // done exactly as the model gives it: a FENCE once it and the earlier invalidation of the
  // core are complete, an ORDER once the core's invalidations are complete, never an INVAL
  for (genvar c = 0; c < NCORES; c++) begin : g_done
    assert property (@(posedge clk) disable iff (rst)
      s_fence_done_valid[c] |-> !m_inval_busy[c])
    else $error("sdn: core %0d done while an earlier invalidation of the core is incomplete", c);

    assert property (@(posedge clk) disable iff (rst)
      s_fence_done_valid[c] |-> m_order_reg[c] || (m_shown[c*2+:2] != '0))
    else $error("sdn: core %0d done with no FENCE or ORDER complete", c);

    assert property (@(posedge clk) disable iff (rst) s_fence_done_valid[c] == m_done[c])
    else $error("sdn: core %0d done %0d, expected %0d", c, $sampled(s_fence_done_valid[c]),
                $sampled(m_done[c]));

    // no done of a FENCE after a cycle in which a marked walk still had an a/d write
    // outstanding
    assert property (@(posedge clk) disable iff (rst)
      !$past(rst) && s_fence_done_valid[c] && !$past(s_fence_done_valid[c]) && !m_order_reg[c] |->
        !$past(walk_write_wait))
    else $error("sdn: core %0d done raised while an a/d write of a marked walk was outstanding", c);
  end

  assert property (@(posedge clk) disable iff (rst) (accepted & ~(m_free & ~m_waits)) == '0)
  else $error("sdn: request accepted beyond two slots or one FENCE or ORDER waiting");

  // slots run from their broadcast until the completion rule holds, and check fills until
  // their own work is done
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (rst) slot_running[s] == (m_run[s] || broadcast[s]))
    else $error("sdn: slot %0d running %0d, expected %0d", s, $sampled(slot_running[s]),
                $sampled(m_run[s] || broadcast[s]));

    assert property (@(posedge clk) disable iff (rst) fence_active[s] == m_window[s])
    else $error("sdn: slot %0d active %0d, expected %0d", s, $sampled(fence_active[s]),
                $sampled(m_window[s]));

    // a window opens only in the broadcast cycle of its slot, so one that has closed stays
    // closed while the slot waits for held responses or a/d writes
    assert property (@(posedge clk) disable iff (rst)
      !$past(rst) && $rose(fence_active[s]) |-> flush_fence_valid && flush_slot[s])
    else $error("sdn: slot %0d fill check opened outside its broadcast cycle", s);

    assert property (@(posedge clk) disable iff (rst)
      !$past(rst) && $fell(fence_active[s]) |-> !$past(slot_busy[s]))
    else $error("sdn: slot %0d fill check closed while probes or scan reads of it remained", s);

    assert property (@(posedge clk) disable iff (rst) m_shown[s] |-> !slot_busy[s])
    else $error("sdn: slot %0d shows done while probes or scan reads of it remain", s);

    assert property (@(posedge clk) disable iff (rst)
      !$past(rst) && $fell(slot_running[s]) |-> !$past(walk_write_wait))
    else $error("sdn: slot %0d completed while an a/d write of a marked walk was outstanding", s);
  end

  // Drain rule, counted from the start of the run and apart from the slot model: a slot
  // completes only after a cycle, two or more after its broadcast, with its own column low.
  logic [1:0] run_age_reg[SLOTS];
  logic [SLOTS-1:0] own_low_reg;
  logic [SLOTS-1:0] own_low;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst || !slot_running[s]) begin
        run_age_reg[s] <= 2'd0;
        own_low_reg[s] <= 1'b0;
      end else if (run_age_reg[s] != 2'd2) begin
        run_age_reg[s] <= run_age_reg[s] + 2'd1;
      end else if (drain_low[s]) begin
        own_low_reg[s] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      own_low[s] = own_low_reg[s] || (run_age_reg[s] == 2'd2 && drain_low[s]);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_drain
    assert property (@(posedge clk) disable iff (rst)
      slot_running[s] && !own_low[s] |=> slot_running[s])
    else $error("sdn: slot %0d completed with its drain high since its settled age", s);

    // the fill check lasts into the settled age, counted apart from the slot model
    assert property (@(posedge clk) disable iff (rst)
      slot_running[s] && run_age_reg[s] != 2'd2 |=> fence_active[s] || !slot_running[s])
    else $error("sdn: slot %0d fill check closed before its settled age", s);
  end

  // the slot named with a broadcast is the one that starts
  assert property (@(posedge clk) disable iff (rst) flush_fence_valid |-> $onehot(flush_slot))
  else $error("sdn: broadcast slot %h is not one-hot", $sampled(flush_slot));

  assert property (@(posedge clk) disable iff (rst) flush_fence_valid |-> flush_slot == broadcast)
  else $error("sdn: broadcast slot %h, expected %h", $sampled(flush_slot), $sampled(broadcast));

  // progress holds
  assert property (@(posedge clk) disable iff (rst) hold |-> s_fence_ready == '0)
  else $error("sdn: fence port ready during a progress hold");

  // Completion within the bound of acceptance, for a slot during which every bank took each
  // op at once, no L1 held a response and no marked walk had a write outstanding. The bound
  // places every probe of every slot twice over and adds two scan passes and the pipeline,
  // because probes and scan reads take a bank in turn.
  localparam int DONE_BOUND = 2 * SLOTS * NDOMAINS + 2 * (1 << SET_W) + 8;

  int done_age[SLOTS];
  logic [SLOTS-1:0] stalled_reg;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst || m_alloc[s]) begin
        done_age[s] <= 0;
        stalled_reg[s] <= 1'b0;
      end else if (m_pending[s] || m_run[s]) begin
        done_age[s] <= done_age[s] + 1;
        if ((mop_valid & ~mop_ready) != '0 || !drain_low[s] || walk_write_wait) begin
          stalled_reg[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_bound
    assert property (@(posedge clk) disable iff (rst)
      (m_pending[s] || m_run[s]) && !stalled_reg[s] |-> done_age[s] < DONE_BOUND)
    else $error("sdn: slot %0d not complete within %0d cycles of acceptance", s, DONE_BOUND);
  end

  // broadcast: one a cycle, in acceptance order, none for an ORDER, and the first operation
  // of a quiet cycle goes out next
  assert property (@(posedge clk) disable iff (rst) !(flush_fence_valid && flush_domain_valid))
  else $error("sdn: fence and domain flush broadcast together");

  assert property (@(posedge clk) disable iff (rst)
    (takes_slot != '0) && (m_pending == '0) |=> flush_fence_valid)
  else $error("sdn: fence not broadcast in the cycle after acceptance");

  assert property (@(posedge clk) disable iff (rst) flush_fence_valid |-> m_pending != '0)
  else $error("sdn: fence broadcast with none accepted");

  assert property (@(posedge clk) disable iff (rst)
    flush_fence_valid |-> flush_fence == broadcast_filter)
  else $error("sdn: broadcast is not the oldest waiting operation");

  // While a bank has probes queued and its scan has members, probes and scan reads take it
  // in turn. An op offered alone may be taken after the other kind appeared, so over the
  // ops taken with both kinds waiting one repeat is allowed and a third op of one kind is not.
  logic [`GCR_NBANKS-1:0] last_probe_reg;
  int repeat_reg[`GCR_NBANKS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < `GCR_NBANKS; b++) begin
      if (rst) begin
        last_probe_reg[b] <= 1'b0;
        repeat_reg[b] <= 0;
      end else if (mop_valid[b] && mop_ready[b]) begin
        last_probe_reg[b] <= mop_probe[b];
        if (!(bank_probes[b] && bank_scans[b])) repeat_reg[b] <= 0;
        else if (mop_probe[b] == last_probe_reg[b]) repeat_reg[b] <= repeat_reg[b] + 1;
        else repeat_reg[b] <= 1;
      end
    end
  end

  for (genvar b = 0; b < `GCR_NBANKS; b++) begin : g_turn
    assert property (@(posedge clk) disable iff (rst)
      mop_valid[b] && mop_ready[b] && bank_probes[b] && bank_scans[b] &&
        mop_probe[b] == last_probe_reg[b] |-> repeat_reg[b] < 2)
    else $error("sdn: bank %0d took the same kind of op three times with probes and a scan waiting", b);

    assert property (@(posedge clk) disable iff (rst)
      mop_valid[b] |-> mop_probe[b] ? bank_probes[b] : bank_scans[b])
    else $error("sdn: bank %0d offers an op of a kind it has no work for", b);

    // an op offered and not taken keeps its kind and set, and a scan read only gains slots
    assert property (@(posedge clk) disable iff (rst)
      mop_valid[b] && !mop_ready[b] |=> mop_valid[b] && $stable(mop_probe[b]) &&
        $stable(mop_set[b*SET_W+:SET_W]) &&
        ((mop_slots[b*SLOTS+:SLOTS] & $past(mop_slots[b*SLOTS+:SLOTS])) ==
         $past(mop_slots[b*SLOTS+:SLOTS])))
    else $error("sdn: bank %0d op changed before the bank took it", b);
  end

  // domain flush requests and the rekey switch
  assert property (@(posedge clk) disable iff (rst)
    dflush_valid && !dflush_ready |=> dflush_valid && $stable(dflush_domains))
  else $error("sdn: domain flush request changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) switch_ready |-> switch_valid && flush_domain_valid)
  else $error("sdn: rekey switch taken without its domain flush");

  assert property (@(posedge clk) disable iff (rst)
    switch_valid && !switch_ready |=> $stable(switch_domain))
  else $error("sdn: rekey switch domain changed before it was taken");

  // counter events: a FENCE, INVAL or code 3 counts, an ORDER does not
  assert property (@(posedge clk) disable iff (rst) stat_fence == takes_slot)
  else $error("sdn: fence event differs from the acceptances");

endmodule

bind gcr_sdn gcr_sdn_chk #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS),
    .SET_W   (SET_W)
) u_gcr_sdn_chk (
    .clk                (clk),
    .rst                (rst),
    .s_fence_valid      (s_fence_valid),
    .s_fence_ready      (s_fence_ready),
    .s_fence_type       (s_fence_type),
    .s_fence_op         (s_fence_op),
    .s_fence_addr       (s_fence_addr),
    .s_fence_addr_valid (s_fence_addr_valid),
    .s_fence_asid       (s_fence_asid),
    .s_fence_asid_valid (s_fence_asid_valid),
    .s_fence_vmid       (s_fence_vmid),
    .s_fence_vmid_valid (s_fence_vmid_valid),
    .s_fence_domain     (s_fence_domain),
    .s_fence_domain_only(s_fence_domain_only),
    .s_fence_done_valid (s_fence_done_valid),
    .s_fence_done_ready (s_fence_done_ready),
    .fence_hold         (fence_hold),
    .walk_hold          (walk_hold),
    .mop_starve         (mop_starve),
    .mop_valid          (mop_valid),
    .mop_ready          (mop_ready),
    .mop_set            (mop_set),
    .mop_slots          (mop_slots),
    .fence_drain        (fence_drain),
    .walk_write_wait    (walk_write_wait),
    .dflush_valid       (dflush_valid),
    .dflush_ready       (dflush_ready),
    .dflush_domains     (dflush_domains),
    .switch_valid       (switch_valid),
    .switch_ready       (switch_ready),
    .switch_domain      (switch_domain),
    .flush_fence_valid  (flush_fence_valid),
    .flush_fence        (flush_fence),
    .flush_slot         (flush_slot),
    .flush_domain_valid (flush_domain_valid),
    .fence_filters      (fence_filters),
    .fence_active       (fence_active),
    .slot_running       (running),
    .slot_busy          (slot_busy),
    .mop_probe          (mop_probe),
    .bank_probes        (bank_probes),
    .bank_scans         (bank_scans),
    .stat_fence         (stat_fence)
);
