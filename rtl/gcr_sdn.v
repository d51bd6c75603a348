`include "gcr_defs.vh"

module gcr_sdn #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    // fence ports
    input  wire [            NCORES-1:0] s_fence_valid,
    output wire [            NCORES-1:0] s_fence_ready,
    input  wire [          NCORES*2-1:0] s_fence_type,
    input  wire [          NCORES*2-1:0] s_fence_op,
    // only the page number bits 58:12 of the address are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  NCORES*`GCR_VA_W-1:0] s_fence_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            NCORES-1:0] s_fence_addr_valid,
    input  wire [NCORES*`GCR_ASID_W-1:0] s_fence_asid,
    input  wire [            NCORES-1:0] s_fence_asid_valid,
    input  wire [NCORES*`GCR_VMID_W-1:0] s_fence_vmid,
    input  wire [            NCORES-1:0] s_fence_vmid_valid,
    input  wire [ NCORES*`GCR_DOM_W-1:0] s_fence_domain,
    input  wire [            NCORES-1:0] s_fence_domain_only,
    output wire [            NCORES-1:0] s_fence_done_valid,
    input  wire [            NCORES-1:0] s_fence_done_ready,

    // progress holds, response drain per l1 and slot, and a/d writes of marked walks
    input wire [                        2*NCORES-1:0] fence_hold,
    input wire                                        walk_hold,
    input wire [2*NCORES*NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain,
    input wire                                        walk_write_wait,

    // domain flush requests and the rekey switch
    input  wire                  dflush_valid,
    output wire                  dflush_ready,
    input  wire [  NDOMAINS-1:0] dflush_domains,
    input  wire                  switch_valid,
    output wire                  switch_ready,
    input  wire [`GCR_DOM_W-1:0] switch_domain,
    input  wire [  NDOMAINS-1:0] key_valid,

    // fence lane of the index unit
    output wire [    `GCR_VPN_W-1:0] lane_vpn,
    output wire                      lane_virt,
    output wire [   `GCR_VMID_W-1:0] lane_vmid,
    output wire [    `GCR_DOM_W-1:0] lane_domain,
    input  wire [   `GCR_BANK_W-1:0] lane_bank,
    input  wire [`GCR_SET_W_MAX-1:0] lane_set,

    // broadcast
    output wire                               flush_fence_valid,
    output wire [           `GCR_FENCE_W-1:0] flush_fence,
    output wire [NCORES*`GCR_FENCE_SLOTS-1:0] flush_slot,
    output wire                               flush_domain_valid,
    output wire [               NDOMAINS-1:0] flush_domains,

    // bank maintenance ops and the filters of running slots
    output wire [                         `GCR_NBANKS-1:0] mop_valid,
    input  wire [                         `GCR_NBANKS-1:0] mop_ready,
    output wire [                   `GCR_NBANKS*SET_W-1:0] mop_set,
    output wire [ `GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_slots,
    input  wire [ `GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] mop_busy,
    input  wire [                         `GCR_NBANKS-1:0] mop_starve,
    output wire [NCORES*`GCR_FENCE_SLOTS*`GCR_FENCE_W-1:0] fence_filters,
    output wire [             NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    output wire                                            lookup_block,

    // fence or invalidation accepted, per core
    output wire [NCORES-1:0] stat_fence
);

  localparam FENCE_W = `GCR_FENCE_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam PAGE_SHIFT = 12;
  localparam SLOTS = NCORES * `GCR_FENCE_SLOTS;

  // slot states, two slots per core (slot c*2+k)
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_QUEUED = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // broadcast age at which the drain is sampled and fills started before the broadcast have written
  localparam [1:0] AGE_SETTLED = 2'd2;

  function [SLOTS-1:0] lowest_slot;
    input [SLOTS-1:0] bits;
    integer i;
    reg found;
    begin
      lowest_slot = {SLOTS{1'b0}};
      found = 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (bits[i] && !found) begin
          lowest_slot[i] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  function [NCORES-1:0] lowest_core;
    input [NCORES-1:0] bits;
    integer i;
    reg found;
    begin
      lowest_core = {NCORES{1'b0}};
      found = 1'b0;
      for (i = 0; i < NCORES; i = i + 1) begin
        if (bits[i] && !found) begin
          lowest_core[i] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // port requests as filters: type 3 becomes HFENCE.GVMA, HFENCE.VVMA always
  // carries its VMID, and fields a type ignores are cleared
  wire [NCORES*FENCE_W-1:0] port_filters;
  wire [NCORES-1:0] port_order;
  wire [NCORES-1:0] port_inval;

  genvar c;
  generate
    for (c = 0; c < NCORES; c = c + 1) begin : g_port
      wire [1:0] raw_type = s_fence_type[c*2+:2];
      wire [1:0] fence_type = raw_type[1] ? `GCR_FENCE_GVMA : raw_type;
      wire asid_used = s_fence_asid_valid[c] && (fence_type != `GCR_FENCE_GVMA);
      wire vmid_used = (fence_type == `GCR_FENCE_VVMA) ||
          (fence_type == `GCR_FENCE_GVMA && s_fence_vmid_valid[c]);
      wire [FENCE_W-1:0] filter;

      assign filter[`GCR_FENCE_TYPE] = fence_type;
      assign filter[`GCR_FENCE_AV] = s_fence_addr_valid[c];
      assign filter[`GCR_FENCE_VPN] = s_fence_addr_valid[c] ?
          s_fence_addr[c*`GCR_VA_W+PAGE_SHIFT+:`GCR_VPN_W] : {`GCR_VPN_W{1'b0}};
      assign filter[`GCR_FENCE_ASV] = asid_used;
      assign filter[`GCR_FENCE_ASID] = asid_used ?
          s_fence_asid[c*`GCR_ASID_W+:`GCR_ASID_W] : {`GCR_ASID_W{1'b0}};
      assign filter[`GCR_FENCE_VMV] = vmid_used;
      assign filter[`GCR_FENCE_VMID] = vmid_used ?
          s_fence_vmid[c*`GCR_VMID_W+:`GCR_VMID_W] : {`GCR_VMID_W{1'b0}};
      assign filter[`GCR_FENCE_DOM] = s_fence_domain[c*DOM_W+:DOM_W];
      assign filter[`GCR_FENCE_DONLY] = s_fence_domain_only[c];
      assign port_filters[c*FENCE_W+:FENCE_W] = filter;

      // code 3 is reserved and acts as FENCE
      assign port_order[c] = (s_fence_op[c*2+:2] == `GCR_FOP_ORDER);
      assign port_inval[c] = (s_fence_op[c*2+:2] == `GCR_FOP_INVAL);
    end
  endgenerate

  // slot state; a fence slot shows done, an invalidation slot frees when complete
  reg [SLOTS*2-1:0] state_reg;
  reg [SLOTS*FENCE_W-1:0] filter_reg;
  reg [SLOTS*2-1:0] age_reg;
  reg [SLOTS-1:0] drained_reg;
  reg [SLOTS-1:0] checked_reg;
  reg [SLOTS-1:0] fence_reg;
  wire [SLOTS-1:0] slot_busy;

  // an ORDER waits without a slot
  reg [NCORES-1:0] order_reg;

  reg [SLOTS-1:0] idle;
  reg [SLOTS-1:0] queued;
  reg [SLOTS-1:0] running;
  reg [SLOTS-1:0] finished;
  integer s;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      idle[s]     = (state_reg[s*2+:2] == ST_IDLE);
      queued[s]   = (state_reg[s*2+:2] == ST_QUEUED);
      running[s]  = (state_reg[s*2+:2] == ST_RUN);
      finished[s] = (state_reg[s*2+:2] == ST_DONE);
    end
  end

  // per core: a free slot, and a FENCE or ORDER waiting for its done
  reg [NCORES-1:0] core_free;
  reg [NCORES-1:0] core_waits;
  reg [NCORES-1:0] core_empty;
  reg [NCORES-1:0] fence_shown;
  integer k;

  always @* begin
    for (k = 0; k < NCORES; k = k + 1) begin
      core_free[k] = idle[k*2] || idle[k*2+1];
      core_empty[k] = idle[k*2] && idle[k*2+1];
      core_waits[k] = order_reg[k] || (fence_reg[k*2] && !idle[k*2]) ||
          (fence_reg[k*2+1] && !idle[k*2+1]);
      fence_shown[k] = (finished[k*2] && idle[k*2+1]) || (finished[k*2+1] && idle[k*2]);
    end
  end

  // broadcast order: fences, invalidations and domain flushes go out one a cycle in the
  // order they were accepted, so a port takes a request only when nothing older waits
  reg dq_valid_reg;
  reg [NDOMAINS-1:0] dq_domains_reg;
  reg dq_switch_reg;
  reg bc_switch_reg;

  wire nothing_waits = !(|queued) && !dq_valid_reg;
  wire hold = (|fence_hold) || walk_hold || (|mop_starve);
  wire switch_taken = dq_switch_reg || bc_switch_reg;
  wire switch_accept = !rst && switch_valid && nothing_waits && !switch_taken;

  assign s_fence_ready = {NCORES{!rst && nothing_waits && !hold}} & core_free & ~core_waits;
  assign dflush_ready  = !rst && nothing_waits;

  wire [NCORES-1:0] accepted = s_fence_valid & s_fence_ready;
  wire [NCORES-1:0] takes_slot = accepted & ~port_order;
  wire dflush_accept = dflush_valid && dflush_ready;

  // a core's request takes its lowest idle slot
  reg [SLOTS-1:0] alloc;

  always @* begin
    for (k = 0; k < NCORES; k = k + 1) begin
      alloc[k*2]   = takes_slot[k] && idle[k*2];
      alloc[k*2+1] = takes_slot[k] && !idle[k*2] && idle[k*2+1];
    end
  end

  // choose the next broadcast; queued slots were all accepted in one cycle, one per core,
  // so the lowest slot is the oldest
  wire [ SLOTS-1:0] pick_old = lowest_slot(queued);
  wire [NCORES-1:0] pick_core = lowest_core(takes_slot);
  reg  [ SLOTS-1:0] pick_new;

  always @* begin
    for (k = 0; k < NCORES; k = k + 1) begin
      pick_new[k*2]   = alloc[k*2] && pick_core[k];
      pick_new[k*2+1] = alloc[k*2+1] && pick_core[k];
    end
  end

  wire pick_fence = (|queued) || (!dq_valid_reg && (|takes_slot));
  wire pick_domain = !(|queued) && dq_valid_reg;
  wire [SLOTS-1:0] pick = (|queued) ? pick_old : (dq_valid_reg ? {SLOTS{1'b0}} : pick_new);
  reg [FENCE_W-1:0] pick_filter;
  integer pf;

  always @* begin
    pick_filter = {FENCE_W{1'b0}};
    for (pf = 0; pf < SLOTS; pf = pf + 1) begin
      pick_filter = pick_filter | ({FENCE_W{pick_old[pf] && (|queued)}} &
          filter_reg[pf*FENCE_W+:FENCE_W]);
    end
    for (pf = 0; pf < NCORES; pf = pf + 1) begin
      pick_filter = pick_filter | ({FENCE_W{pick_core[pf] && !(|queued)}} &
          port_filters[pf*FENCE_W+:FENCE_W]);
    end
  end

  // set-array work of the chosen fence: probes for an address (HFENCE.GVMA
  // only with a VMID), a scan for an ASID or VMID without address
  wire [1:0] pick_type = pick_filter[`GCR_FENCE_TYPE];
  wire pick_av = pick_filter[`GCR_FENCE_AV];
  wire pick_probe = pick_av && (pick_type != `GCR_FENCE_GVMA || pick_filter[`GCR_FENCE_VMV]);
  wire pick_scan = !pick_av && ((pick_type == `GCR_FENCE_VVMA) ||
      (pick_type == `GCR_FENCE_SFENCE && pick_filter[`GCR_FENCE_ASV]) ||
      (pick_type == `GCR_FENCE_GVMA && pick_filter[`GCR_FENCE_VMV]));

  wire [NDOMAINS-1:0] switch_hot = {{(NDOMAINS - 1) {1'b0}}, 1'b1} << switch_domain;

  reg bc_fence_valid_reg;
  reg [FENCE_W-1:0] bc_fence_reg;
  reg [SLOTS-1:0] bc_slot_reg;
  reg bc_domain_valid_reg;
  reg [NDOMAINS-1:0] bc_domains_reg;

  always @(posedge clk) begin
    if (rst) begin
      bc_fence_valid_reg  <= 1'b0;
      bc_domain_valid_reg <= 1'b0;
      bc_switch_reg       <= 1'b0;
      dq_valid_reg        <= 1'b0;
      dq_switch_reg       <= 1'b0;
    end else begin
      bc_fence_valid_reg  <= pick_fence;
      bc_domain_valid_reg <= pick_domain;
      bc_switch_reg       <= pick_domain && dq_switch_reg;
      if (dflush_accept || switch_accept) begin
        dq_valid_reg  <= 1'b1;
        dq_switch_reg <= switch_accept;
      end else if (pick_domain) begin
        dq_valid_reg  <= 1'b0;
        dq_switch_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    bc_fence_reg   <= pick_filter;
    bc_slot_reg    <= pick;
    bc_domains_reg <= dq_domains_reg;
    if (dflush_accept || switch_accept) begin
      dq_domains_reg <= ({NDOMAINS{dflush_accept}} & dflush_domains) |
          ({NDOMAINS{switch_accept}} & switch_hot);
    end
  end

  assign flush_fence_valid  = bc_fence_valid_reg;
  assign flush_fence        = bc_fence_reg;
  assign flush_slot         = bc_slot_reg;
  assign flush_domain_valid = bc_domain_valid_reg;
  assign flush_domains      = bc_domains_reg;
  assign switch_ready       = bc_switch_reg;

  // probes and scans; the per-bank choice is watched by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_NBANKS-1:0] bank_probes;
  wire [`GCR_NBANKS-1:0] bank_scans;
  wire [`GCR_NBANKS-1:0] mop_probe;
  /* verilator lint_on UNUSEDSIGNAL */

  gcr_sdn_ops #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS),
      .SET_W   (SET_W)
  ) u_ops (
      .clk         (clk),
      .rst         (rst),
      .start_valid (pick_fence),
      .start_slot  (pick),
      .start_probe (pick_probe),
      .start_scan  (pick_scan),
      .start_filter(pick_filter),
      .filters     (filter_reg),
      .key_valid   (key_valid),
      .lane_vpn    (lane_vpn),
      .lane_virt   (lane_virt),
      .lane_vmid   (lane_vmid),
      .lane_domain (lane_domain),
      .lane_bank   (lane_bank),
      .lane_set    (lane_set),
      .mop_valid   (mop_valid),
      .mop_ready   (mop_ready),
      .mop_set     (mop_set),
      .mop_slots   (mop_slots),
      .mop_busy    (mop_busy),
      .mop_probe   (mop_probe),
      .bank_probes (bank_probes),
      .bank_scans  (bank_scans),
      .slot_busy   (slot_busy),
      .lookup_block(lookup_block)
  );

  // drain of each slot: no l1 holds a response marked for it (l1 l, slot s at bit l*SLOTS+s)
  reg [SLOTS-1:0] drain_low;
  reg [SLOTS-1:0] drain_high;
  integer l;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      drain_high[s] = 1'b0;
      for (l = 0; l < 2 * NCORES; l = l + 1) begin
        drain_high[s] = drain_high[s] | fence_drain[l*SLOTS+s];
      end
      drain_low[s] = !drain_high[s];
    end
  end

  // completion: ops finished, fills that entered before the broadcast
  // written, and the held responses of the slot drained in a cycle two or more after it.
  // A walk marked by the broadcast raises its write wait in the broadcast cycle and keeps
  // it up until the B response, so a wait read from the settled age on lets no done pass.
  reg [SLOTS-1:0] settled;
  reg [SLOTS-1:0] complete;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      settled[s] = (age_reg[s*2+:2] == AGE_SETTLED);
      complete[s] = running[s] && settled[s] && !slot_busy[s] && (drained_reg[s] || drain_low[s]) &&
          !walk_write_wait;
    end
  end

  // done of a core: its FENCE is complete and the earlier invalidation in its other slot
  // has freed, or its ORDER waits with both slots free
  wire [NCORES-1:0] done_valid = {NCORES{!rst}} & (fence_shown | (order_reg & core_empty));
  wire [NCORES-1:0] done_taken = done_valid & s_fence_done_ready;

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= {SLOTS{ST_IDLE}};
      age_reg     <= {(SLOTS * 2) {1'b0}};
      drained_reg <= {SLOTS{1'b0}};
      checked_reg <= {SLOTS{1'b0}};
      fence_reg   <= {SLOTS{1'b0}};
      order_reg   <= {NCORES{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (alloc[s]) begin
          state_reg[s*2+:2] <= pick[s] ? ST_RUN : ST_QUEUED;
          fence_reg[s] <= !port_inval[s/2];
        end else if (queued[s] && pick[s]) begin
          state_reg[s*2+:2] <= ST_RUN;
        end else if (complete[s]) begin
          state_reg[s*2+:2] <= fence_reg[s] ? ST_DONE : ST_IDLE;
        end else if (finished[s] && done_taken[s/2]) begin
          state_reg[s*2+:2] <= ST_IDLE;
        end

        if (pick[s]) begin
          age_reg[s*2+:2] <= 2'd0;
          drained_reg[s]  <= 1'b0;
        end else if (running[s]) begin
          if (!settled[s]) begin
            age_reg[s*2+:2] <= age_reg[s*2+:2] + 1'b1;
          end else if (drain_low[s]) begin
            drained_reg[s] <= 1'b1;
          end
        end
        checked_reg[s] <= running[s] && !pick[s] && (checked_reg[s] || (settled[s] && !slot_busy[s]));
      end
      order_reg <= (order_reg & ~done_taken) | (accepted & port_order);
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (alloc[s]) begin
        filter_reg[s*FENCE_W+:FENCE_W] <= port_filters[(s/2)*FENCE_W+:FENCE_W];
      end
    end
  end

  assign s_fence_done_valid = done_valid;
  assign fence_filters = filter_reg;
  // Fills are checked against a slot only until its own work is done. Every later fill comes
  // from a walk that began after the broadcast, and a slot that waits on held responses
  // or a/d writes must not keep other cores' fills out of the l2.
  assign fence_active = running & ~checked_reg;
  assign stat_fence = takes_slot;

endmodule
