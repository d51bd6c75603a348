`include "gcr_defs.vh"

module gcr_sdn_ops #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    // slot chosen for broadcast in the next cycle
    input wire                               start_valid,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] start_slot,
    input wire                               start_probe,
    input wire                               start_scan,
    // only the fields that place probes are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                `GCR_FENCE_W-1:0] start_filter,
    /* verilator lint_on UNUSEDSIGNAL */

    // filters of every slot and the domains that hold l2 entries
    input wire [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] filters,
    input wire [                            NDOMAINS-1:0] key_valid,

    // fence lane of the index unit
    output wire [    `GCR_VPN_W-1:0] lane_vpn,
    output wire                      lane_virt,
    output wire [   `GCR_VMID_W-1:0] lane_vmid,
    output wire [    `GCR_DOM_W-1:0] lane_domain,
    input  wire [   `GCR_BANK_W-1:0] lane_bank,
    // set bits above SET_W are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GCR_SET_W_MAX-1:0] lane_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // maintenance ops into the banks
    output wire [                        `GCR_NBANKS-1:0] mop_valid,
    input  wire [                        `GCR_NBANKS-1:0] mop_ready,
    output wire [                  `GCR_NBANKS*SET_W-1:0] mop_set,
    output wire [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input  wire [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy,

    // per bank: the offered op is a probe, probes are queued, the scan has members
    output wire [`GCR_NBANKS-1:0] mop_probe,
    output wire [`GCR_NBANKS-1:0] bank_probes,
    output wire [`GCR_NBANKS-1:0] bank_scans,

    // work left per slot, and lookups held behind probes not yet queued
    output wire [NCORES*`GCR_FENCE_SLOTS-1:0] slot_busy,
    output wire                               lookup_block
);

  localparam BANKS = `GCR_NBANKS;
  localparam FENCE_W = `GCR_FENCE_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam SLOTS = NCORES * `GCR_FENCE_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam ORDER_DEPTH = 1 << SLOT_W;
  localparam SETS = 1 << SET_W;
  localparam LEFT_W = SET_W + 1;
  localparam [LEFT_W-1:0] FULL_PASS = SETS[LEFT_W-1:0];
  localparam QDEPTH = 4;
  localparam QPTR_W = 2;
  localparam QCOUNT_W = 3;
  localparam [QCOUNT_W-1:0] QROOM = 3'd2;

  // lowest set bit as an index
  function [DOM_W-1:0] lowest_domain;
    input [NDOMAINS-1:0] bits;
    integer i;
    reg found;
    begin
      lowest_domain = {DOM_W{1'b0}};
      found = 1'b0;
      for (i = 0; i < NDOMAINS; i = i + 1) begin
        if (bits[i] && !found) begin
          lowest_domain = i[DOM_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // probe generation: one domain a cycle through the fence lane
  reg [SLOTS-1:0] gen_pending_reg;
  reg gen_active_reg;
  reg [SLOT_W-1:0] gen_slot_reg;
  reg [NDOMAINS-1:0] gen_left_reg;
  reg [DOM_W-1:0] gen_domain_reg;
  reg [`GCR_VPN_W-1:0] gen_vpn_reg;
  reg gen_virt_reg;
  reg [`GCR_VMID_W-1:0] gen_vmid_reg;

  reg stage_valid_reg;
  reg [`GCR_BANK_W-1:0] stage_bank_reg;
  reg [SET_W-1:0] stage_set_reg;
  reg [SLOT_W-1:0] stage_slot_reg;

  // Pending slots are taken in broadcast order from a queue of slot numbers. A slot whose
  // domains hold no key in the cycle after its broadcast has nothing to place and leaves
  // at once, before it joins the queue, so it never waits for others. A valid key stays
  // valid until reset, so a slot in the queue keeps its keys.
  reg new_valid_reg;
  reg [SLOT_W-1:0] new_slot_reg;
  reg [SLOT_W-1:0] order_reg[0:ORDER_DEPTH-1];
  reg [SLOT_W:0] order_head_reg;
  reg [SLOT_W:0] order_tail_reg;

  // one-hot forms of the slot numbers
  wire [SLOTS-1:0] new_hot;
  wire [SLOTS-1:0] head_hot;
  wire [SLOTS-1:0] next_hot;
  wire [SLOTS-1:0] gen_hot;
  wire [SLOTS-1:0] stage_hot;
  wire [SLOT_W-1:0] order_head = order_reg[order_head_reg[SLOT_W-1:0]];
  wire order_empty = (order_head_reg == order_tail_reg);
  wire [SLOT_W-1:0] next_slot = order_empty ? new_slot_reg : order_head;
  reg [SLOT_W-1:0] start_index;
  integer si;

  genvar h;
  generate
    for (h = 0; h < SLOTS; h = h + 1) begin : g_hot
      assign new_hot[h] = (new_slot_reg == h);
      assign head_hot[h] = (order_head == h);
      assign next_hot[h] = (next_slot == h);
      assign gen_hot[h] = (gen_slot_reg == h);
      assign stage_hot[h] = (stage_slot_reg == h);
    end
  endgenerate

  always @* begin
    start_index = {SLOT_W{1'b0}};
    for (si = 0; si < SLOTS; si = si + 1) begin
      start_index = start_index | ({SLOT_W{start_slot[si]}} & si[SLOT_W-1:0]);
    end
  end

  // The newest slot's filter is kept here as it was broadcast, so that its key check and
  // the load of the lane need no select over every slot. Its slot keeps that filter.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FENCE_W-1:0] new_filter_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire new_domain_only = new_filter_reg[`GCR_FENCE_DONLY];
  wire [DOM_W-1:0] new_domain = new_filter_reg[`GCR_FENCE_DOM];

  // a probe is generated only with room for two more in every queue
  wire [BANKS-1:0] queue_room;
  wire issue = gen_active_reg && (&queue_room);
  reg [NDOMAINS-1:0] gen_left_next;
  integer gd;

  always @* begin
    gen_left_next = gen_left_reg;
    for (gd = 0; gd < NDOMAINS; gd = gd + 1) begin
      if (gen_domain_reg == gd[DOM_W-1:0]) begin
        gen_left_next[gd] = 1'b0;
      end
    end
  end

  // next slot to generate, with the domains that hold entries for it
  wire [NDOMAINS-1:0] new_domains;
  wire new_keyed = |new_domains;
  wire new_drop = new_valid_reg && !new_keyed;
  wire next_valid = !order_empty || (new_valid_reg && new_keyed);
  wire [SLOTS-1:0] load_slot = {SLOTS{next_valid}} & next_hot;

  // the next slot is loaded in the cycle of the last probe of the one before
  wire gen_free = !gen_active_reg || (issue && !(|gen_left_next));
  wire load = gen_free && (|gen_pending_reg);
  wire order_pop = load && !order_empty;
  wire order_push = new_valid_reg && new_keyed && !(load && order_empty);
  reg [FENCE_W-1:0] head_filter;
  integer lf;

  always @* begin
    head_filter = {FENCE_W{1'b0}};
    for (lf = 0; lf < SLOTS; lf = lf + 1) begin
      head_filter = head_filter | ({FENCE_W{head_hot[lf]}} & filters[lf*FENCE_W+:FENCE_W]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [FENCE_W-1:0] load_filter = order_empty ? new_filter_reg : head_filter;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [NDOMAINS-1:0] load_domains;

  genvar kd;
  generate
    for (kd = 0; kd < NDOMAINS; kd = kd + 1) begin : g_keyed
      assign new_domains[kd] = key_valid[kd] && (!new_domain_only || new_domain == kd);
      assign load_domains[kd] = key_valid[kd] && next_valid &&
          (!load_filter[`GCR_FENCE_DONLY] || load_filter[`GCR_FENCE_DOM] == kd);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      gen_pending_reg <= {SLOTS{1'b0}};
      gen_active_reg  <= 1'b0;
      stage_valid_reg <= 1'b0;
      new_valid_reg   <= 1'b0;
      order_head_reg  <= {(SLOT_W + 1) {1'b0}};
      order_tail_reg  <= {(SLOT_W + 1) {1'b0}};
    end else begin
      gen_pending_reg <= (gen_pending_reg & ~({SLOTS{load}} & load_slot) &
          ~({SLOTS{new_drop}} & new_hot)) |
          ({SLOTS{start_valid && start_probe}} & start_slot);
      new_valid_reg <= start_valid && start_probe;
      if (order_pop) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
      if (order_push) begin
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      if (load) begin
        gen_active_reg <= |load_domains;
      end else if (issue) begin
        gen_active_reg <= |gen_left_next;
      end
      stage_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    new_slot_reg <= start_index;
    new_filter_reg <= start_filter;
    if (order_push) begin
      order_reg[order_tail_reg[SLOT_W-1:0]] <= new_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      gen_slot_reg   <= next_slot;
      gen_left_reg   <= load_domains;
      gen_domain_reg <= lowest_domain(load_domains);
      gen_vpn_reg    <= load_filter[`GCR_FENCE_VPN];
      gen_virt_reg   <= (load_filter[`GCR_FENCE_TYPE] != `GCR_FENCE_SFENCE);
      gen_vmid_reg   <= load_filter[`GCR_FENCE_VMID];
    end else if (issue) begin
      gen_left_reg   <= gen_left_next;
      gen_domain_reg <= lowest_domain(gen_left_next);
    end
  end

  assign lane_vpn    = gen_vpn_reg;
  assign lane_virt   = gen_virt_reg;
  assign lane_vmid   = gen_vmid_reg;
  assign lane_domain = gen_domain_reg;

  // lane result registered before it joins a bank's probe queue
  always @(posedge clk) begin
    if (issue) begin
      stage_bank_reg <= lane_bank;
      stage_set_reg  <= lane_set[SET_W-1:0];
      stage_slot_reg <= gen_slot_reg;
    end
  end

  // per bank: probe queue and scan pointer, which take s1 in turn while both have work
  reg [BANKS*SLOTS-1:0] scan_slots;
  reg [SLOTS-1:0] queued_slots;
  reg [SLOTS-1:0] busy_slots;
  wire [BANKS*SLOTS-1:0] bank_queued;
  wire [BANKS-1:0] scan_fire;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg [SET_W-1:0] set_reg[0:QDEPTH-1];
      reg [SLOT_W-1:0] slot_reg[0:QDEPTH-1];
      reg [QDEPTH-1:0] valid_reg;
      reg [QPTR_W-1:0] head_reg;
      reg [QPTR_W-1:0] tail_reg;
      reg [QCOUNT_W-1:0] count_reg;
      reg [SET_W-1:0] scan_set_reg;
      reg [SLOTS-1:0] queued;
      wire [QDEPTH*SLOTS-1:0] entry_hot;
      integer qe;
      genvar eh;
      genvar es;

      for (eh = 0; eh < QDEPTH; eh = eh + 1) begin : g_entry
        for (es = 0; es < SLOTS; es = es + 1) begin : g_slot
          assign entry_hot[eh*SLOTS+es] = (slot_reg[eh] == es);
        end
      end

      reg  scan_wait_reg;
      reg  probe_wait_reg;
      reg  turn_reg;

      // An op offered and not taken stays offered, so that it never changes before the bank
      // takes it. Only fences that join may widen a scan read. Otherwise the kind that did
      // not fire last goes first, so probes cannot hold a scan back.
      wire has_probe = (count_reg != {QCOUNT_W{1'b0}});
      wire has_scan = |scan_slots[b*SLOTS+:SLOTS];
      wire probe_op = has_probe && !scan_wait_reg && (probe_wait_reg || !has_scan || !turn_reg);
      wire fire = mop_valid[b] && mop_ready[b];
      wire push = stage_valid_reg && (stage_bank_reg == b);
      wire pop = fire && probe_op;

      assign scan_fire[b] = fire && !probe_op;

      assign queue_room[b] = (count_reg <= QROOM);
      assign mop_valid[b] = has_probe || has_scan;
      assign mop_set[b*SET_W+:SET_W] = probe_op ? set_reg[head_reg] : scan_set_reg;
      assign mop_slots[b*SLOTS+:SLOTS] = probe_op ? entry_hot[head_reg*SLOTS+:SLOTS] :
          scan_slots[b*SLOTS+:SLOTS];
      assign mop_probe[b] = probe_op;
      assign bank_probes[b] = has_probe;
      assign bank_scans[b] = has_scan;

      always @* begin
        queued = {SLOTS{1'b0}};
        for (qe = 0; qe < QDEPTH; qe = qe + 1) begin
          queued = queued | ({SLOTS{valid_reg[qe]}} & entry_hot[qe*SLOTS+:SLOTS]);
        end
      end

      assign bank_queued[b*SLOTS+:SLOTS] = queued;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg      <= {QDEPTH{1'b0}};
          head_reg       <= {QPTR_W{1'b0}};
          tail_reg       <= {QPTR_W{1'b0}};
          count_reg      <= {QCOUNT_W{1'b0}};
          scan_set_reg   <= {SET_W{1'b0}};
          scan_wait_reg  <= 1'b0;
          probe_wait_reg <= 1'b0;
          turn_reg       <= 1'b0;
        end else begin
          scan_wait_reg  <= mop_valid[b] && !mop_ready[b] && !probe_op;
          probe_wait_reg <= mop_valid[b] && !mop_ready[b] && probe_op;
          if (fire) begin
            turn_reg <= probe_op;
          end
          if (push) begin
            valid_reg[tail_reg] <= 1'b1;
            tail_reg <= tail_reg + 1'b1;
          end
          if (pop) begin
            valid_reg[head_reg] <= 1'b0;
            head_reg <= head_reg + 1'b1;
          end
          count_reg <= count_reg + {{(QCOUNT_W - 1) {1'b0}}, push} - {{(QCOUNT_W - 1) {1'b0}}, pop};
          if (scan_fire[b]) begin
            scan_set_reg <= scan_set_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          set_reg[tail_reg]  <= stage_set_reg;
          slot_reg[tail_reg] <= stage_slot_reg;
        end
      end
    end
  endgenerate

  // scan reads left per slot and bank; a joining slot needs one full pass
  reg [SLOTS*BANKS*LEFT_W-1:0] left_reg;
  integer sc;
  integer sb;

  always @* begin
    for (sb = 0; sb < BANKS; sb = sb + 1) begin
      for (sc = 0; sc < SLOTS; sc = sc + 1) begin
        scan_slots[sb*SLOTS+sc] = (left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] != {LEFT_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      left_reg <= {(SLOTS * BANKS * LEFT_W) {1'b0}};
    end else begin
      for (sc = 0; sc < SLOTS; sc = sc + 1) begin
        for (sb = 0; sb < BANKS; sb = sb + 1) begin
          if (start_valid && start_scan && start_slot[sc]) begin
            left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] <= FULL_PASS;
          end else if (scan_fire[sb] && scan_slots[sb*SLOTS+sc]) begin
            left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] <= left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] - 1'b1;
          end
        end
      end
    end
  end

  // work left per slot: generation, queues, scan reads and ops in s2
  always @* begin
    queued_slots = {SLOTS{1'b0}};
    busy_slots   = {SLOTS{1'b0}};
    for (sb = 0; sb < BANKS; sb = sb + 1) begin
      queued_slots = queued_slots | bank_queued[sb*SLOTS+:SLOTS] | scan_slots[sb*SLOTS+:SLOTS];
      busy_slots   = busy_slots | mop_busy[sb*SLOTS+:SLOTS];
    end
  end

  assign slot_busy = gen_pending_reg | ({SLOTS{gen_active_reg}} & gen_hot) |
      ({SLOTS{stage_valid_reg}} & stage_hot) | queued_slots | busy_slots;

  assign lookup_block = (|gen_pending_reg) || gen_active_reg || stage_valid_reg;

endmodule
