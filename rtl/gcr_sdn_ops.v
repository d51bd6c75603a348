`include "gcr_defs.vh"

module gcr_sdn_ops #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    // fence chosen for broadcast in the next cycle
    input wire              start_valid,
    input wire [NCORES-1:0] start_slot,
    input wire              start_probe,
    input wire              start_scan,

    // filters of every slot and the domains that hold l2 entries
    input wire [NCORES*`GCR_FENCE_W-1:0] filters,
    input wire [           NDOMAINS-1:0] key_valid,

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
    output wire [       `GCR_NBANKS-1:0] mop_valid,
    input  wire [       `GCR_NBANKS-1:0] mop_ready,
    output wire [ `GCR_NBANKS*SET_W-1:0] mop_set,
    output wire [`GCR_NBANKS*NCORES-1:0] mop_slots,
    input  wire [`GCR_NBANKS*NCORES-1:0] mop_busy,

    // work left per slot, and lookups held behind probes not yet queued
    output wire [NCORES-1:0] slot_busy,
    output wire              lookup_block
);

  localparam BANKS = `GCR_NBANKS;
  localparam FENCE_W = `GCR_FENCE_W;
  localparam DOM_W = `GCR_DOM_W;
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
  reg [NCORES-1:0] gen_pending_reg;
  reg gen_active_reg;
  reg [NCORES-1:0] gen_slot_reg;
  reg [NDOMAINS-1:0] gen_left_reg;
  reg [DOM_W-1:0] gen_domain_reg;
  reg [`GCR_VPN_W-1:0] gen_vpn_reg;
  reg gen_virt_reg;
  reg [`GCR_VMID_W-1:0] gen_vmid_reg;

  reg stage_valid_reg;
  reg [`GCR_BANK_W-1:0] stage_bank_reg;
  reg [SET_W-1:0] stage_set_reg;
  reg [NCORES-1:0] stage_slot_reg;

  // pending fences are taken in broadcast order. one whose domains hold no
  // key has nothing to place and leaves at once, so it never waits for others
  reg [NCORES*NCORES-1:0] older_reg;
  reg [NCORES-1:0] keyed;
  reg [NCORES-1:0] oldest;
  // only the domain fields of a slot's filter are used here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FENCE_W-1:0] slot_filter;
  /* verilator lint_on UNUSEDSIGNAL */
  integer ks;
  integer kd;

  always @* begin
    for (ks = 0; ks < NCORES; ks = ks + 1) begin
      slot_filter = filters[ks*FENCE_W+:FENCE_W];
      keyed[ks] = 1'b0;
      for (kd = 0; kd < NDOMAINS; kd = kd + 1) begin
        keyed[ks] = keyed[ks] | (key_valid[kd] && (!slot_filter[`GCR_FENCE_DONLY] ||
            slot_filter[`GCR_FENCE_DOM] == kd[DOM_W-1:0]));
      end
    end
    for (ks = 0; ks < NCORES; ks = ks + 1) begin
      oldest[ks] = gen_pending_reg[ks] && keyed[ks] &&
          !(|(older_reg[ks*NCORES+:NCORES] & gen_pending_reg & keyed));
    end
  end

  // next fence to generate, with the domains that hold entries for it
  wire [NCORES-1:0] load_slot = oldest;
  wire load = !gen_active_reg && (|gen_pending_reg);
  reg [FENCE_W-1:0] load_filter;
  reg [NDOMAINS-1:0] load_domains;
  integer lf;

  always @* begin
    load_filter = {FENCE_W{1'b0}};
    for (lf = 0; lf < NCORES; lf = lf + 1) begin
      load_filter = load_filter | ({FENCE_W{load_slot[lf]}} & filters[lf*FENCE_W+:FENCE_W]);
    end
    for (lf = 0; lf < NDOMAINS; lf = lf + 1) begin
      load_domains[lf] = key_valid[lf] && (|load_slot) && (!load_filter[`GCR_FENCE_DONLY] ||
          load_filter[`GCR_FENCE_DOM] == lf[DOM_W-1:0]);
    end
  end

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

  always @(posedge clk) begin
    if (rst) begin
      gen_pending_reg <= {NCORES{1'b0}};
      gen_active_reg  <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      gen_pending_reg <= (gen_pending_reg & keyed & ~({NCORES{load}} & load_slot)) |
          ({NCORES{start_valid && start_probe}} & start_slot);
      if (load) begin
        gen_active_reg <= |load_domains;
      end else if (issue) begin
        gen_active_reg <= |gen_left_next;
      end
      stage_valid_reg <= issue;
    end
  end

  // older_reg[s*NCORES+o] is set when fence o started before fence s
  always @(posedge clk) begin
    if (rst) begin
      older_reg <= {(NCORES * NCORES) {1'b0}};
    end else if (start_valid && start_probe) begin
      for (ks = 0; ks < NCORES; ks = ks + 1) begin
        for (kd = 0; kd < NCORES; kd = kd + 1) begin
          if (start_slot[ks]) begin
            older_reg[ks*NCORES+kd] <= (kd != ks);
          end else if (start_slot[kd]) begin
            older_reg[ks*NCORES+kd] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      gen_slot_reg   <= load_slot;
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

  // per bank: probe queue ahead of the scan pointer
  reg [BANKS*NCORES-1:0] scan_slots;
  reg [NCORES-1:0] queued_slots;
  reg [NCORES-1:0] busy_slots;
  wire [BANKS*NCORES-1:0] bank_queued;
  wire [BANKS-1:0] scan_fire;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg [SET_W-1:0] set_reg[0:QDEPTH-1];
      reg [NCORES-1:0] slot_reg[0:QDEPTH-1];
      reg [QDEPTH-1:0] valid_reg;
      reg [QPTR_W-1:0] head_reg;
      reg [QPTR_W-1:0] tail_reg;
      reg [QCOUNT_W-1:0] count_reg;
      reg [SET_W-1:0] scan_set_reg;
      reg [NCORES-1:0] queued;
      integer qe;

      reg scan_wait_reg;

      // A scan read offered and not taken stays ahead of a newly queued probe, so that an
      // op never changes before the bank takes it. Only fences that join may widen it.
      wire has_probe = (count_reg != {QCOUNT_W{1'b0}});
      wire probe_op = has_probe && !scan_wait_reg;
      wire fire = mop_valid[b] && mop_ready[b];
      wire push = stage_valid_reg && (stage_bank_reg == b);
      wire pop = fire && probe_op;

      assign scan_fire[b] = fire && !probe_op;

      assign queue_room[b] = (count_reg <= QROOM);
      assign mop_valid[b] = has_probe || (|scan_slots[b*NCORES+:NCORES]);
      assign mop_set[b*SET_W+:SET_W] = probe_op ? set_reg[head_reg] : scan_set_reg;
      assign mop_slots[b*NCORES+:NCORES] = probe_op ? slot_reg[head_reg] :
          scan_slots[b*NCORES+:NCORES];

      always @* begin
        queued = {NCORES{1'b0}};
        for (qe = 0; qe < QDEPTH; qe = qe + 1) begin
          queued = queued | ({NCORES{valid_reg[qe]}} & slot_reg[qe]);
        end
      end

      assign bank_queued[b*NCORES+:NCORES] = queued;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg    <= {QDEPTH{1'b0}};
          head_reg     <= {QPTR_W{1'b0}};
          tail_reg     <= {QPTR_W{1'b0}};
          count_reg    <= {QCOUNT_W{1'b0}};
          scan_set_reg <= {SET_W{1'b0}};
          scan_wait_reg <= 1'b0;
        end else begin
          scan_wait_reg <= mop_valid[b] && !mop_ready[b] && !probe_op;
          if (push) begin
            valid_reg[tail_reg] <= 1'b1;
            tail_reg <= tail_reg + 1'b1;
          end
          if (pop) begin
            valid_reg[head_reg] <= 1'b0;
            head_reg <= head_reg + 1'b1;
          end
          count_reg <= count_reg + {{(QCOUNT_W - 1) {1'b0}}, push} -
              {{(QCOUNT_W - 1) {1'b0}}, pop};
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

  // scan reads left per slot and bank; a joining fence needs one full pass
  reg [NCORES*BANKS*LEFT_W-1:0] left_reg;
  integer sc;
  integer sb;

  always @* begin
    for (sb = 0; sb < BANKS; sb = sb + 1) begin
      for (sc = 0; sc < NCORES; sc = sc + 1) begin
        scan_slots[sb*NCORES+sc] = (left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] != {LEFT_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      left_reg <= {(NCORES * BANKS * LEFT_W) {1'b0}};
    end else begin
      for (sc = 0; sc < NCORES; sc = sc + 1) begin
        for (sb = 0; sb < BANKS; sb = sb + 1) begin
          if (start_valid && start_scan && start_slot[sc]) begin
            left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] <= FULL_PASS;
          end else if (scan_fire[sb] && scan_slots[sb*NCORES+sc]) begin
            left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] <=
                left_reg[(sc*BANKS+sb)*LEFT_W+:LEFT_W] - 1'b1;
          end
        end
      end
    end
  end

  // work left per slot: generation, queues, scan reads and ops in s2
  always @* begin
    queued_slots = {NCORES{1'b0}};
    busy_slots   = {NCORES{1'b0}};
    for (sb = 0; sb < BANKS; sb = sb + 1) begin
      queued_slots = queued_slots | bank_queued[sb*NCORES+:NCORES] | scan_slots[sb*NCORES+:NCORES];
      busy_slots   = busy_slots | mop_busy[sb*NCORES+:NCORES];
    end
  end

  assign slot_busy = gen_pending_reg | ({NCORES{gen_active_reg}} & gen_slot_reg) |
      ({NCORES{stage_valid_reg}} & stage_slot_reg) | queued_slots | busy_slots;

  assign lookup_block = (|gen_pending_reg) || gen_active_reg || stage_valid_reg;

endmodule
