`include "gcr_defs.vh"

// One shootdown unit with stub banks and index lane, checked against a model of the fence
// port. With FIGURES set, the banks take every op at once and the directed cases of the
// latency figures run instead of the random traffic.
module sdn_env #(
    parameter int NCORES   = 3,
    parameter int NDOMAINS = 4,
    parameter int SET_W    = 3,
    parameter int ENV_ID   = 0,
    parameter bit FIGURES  = 1'b0
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  localparam int NBANKS = `GCR_NBANKS;
  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;
  localparam int SETS = 1 << SET_W;
  localparam int FENCE_W = `GCR_FENCE_W;
  localparam int DOM_W = `GCR_DOM_W;
  localparam int VA_W = `GCR_VA_W;
  localparam int ASID_W = `GCR_ASID_W;
  localparam int VMID_W = `GCR_VMID_W;
  localparam int VPN_W = `GCR_VPN_W;
  localparam int CYCLES = 8000;
  localparam int PHASE = 400;
  localparam int RESET_AT = 4100;
  localparam int MAX_REPORTS = 20;

  // model slot states
  localparam int ST_IDLE = 0;
  localparam int ST_QUEUED = 1;
  localparam int ST_RUN = 2;
  localparam int ST_SHOWN = 3;
  localparam int ST_TAKEN = 4;

  // ORDER of a core
  localparam int O_NONE = 0;
  localparam int O_WAIT = 1;
  localparam int O_TAKEN = 2;

  localparam int K_CLEAR = 0;
  localparam int K_PROBE = 1;
  localparam int K_SCAN = 2;

  localparam int I_FENCE = 0;
  localparam int I_FLUSH = 1;
  localparam int I_SWITCH = 2;

  localparam int OP_FENCE = `GCR_FOP_FENCE;
  localparam int OP_INVAL = `GCR_FOP_INVAL;
  localparam int OP_ORDER = `GCR_FOP_ORDER;
  localparam int OP_RESERVED = 3;

  // dut ports
  logic                         rst;
  logic [           NCORES-1:0] s_fence_valid;
  logic [           NCORES-1:0] s_fence_ready;
  logic [         NCORES*2-1:0] s_fence_type;
  logic [         NCORES*2-1:0] s_fence_op;
  logic [      NCORES*VA_W-1:0] s_fence_addr;
  logic [           NCORES-1:0] s_fence_addr_valid;
  logic [    NCORES*ASID_W-1:0] s_fence_asid;
  logic [           NCORES-1:0] s_fence_asid_valid;
  logic [    NCORES*VMID_W-1:0] s_fence_vmid;
  logic [           NCORES-1:0] s_fence_vmid_valid;
  logic [     NCORES*DOM_W-1:0] s_fence_domain;
  logic [           NCORES-1:0] s_fence_domain_only;
  logic [           NCORES-1:0] s_fence_done_valid;
  logic [           NCORES-1:0] s_fence_done_ready;
  logic [         2*NCORES-1:0] fence_hold;
  logic                         walk_hold;
  logic [`GCR_NBANKS-1:0]       mop_starve;
  logic [   2*NCORES*SLOTS-1:0] fence_drain;
  logic                         walk_write_wait;
  logic                         dflush_valid;
  logic                         dflush_ready;
  logic [         NDOMAINS-1:0] dflush_domains;
  logic                         switch_valid;
  logic                         switch_ready;
  logic [            DOM_W-1:0] switch_domain;
  logic [         NDOMAINS-1:0] key_valid;
  logic [            VPN_W-1:0] lane_vpn;
  logic                         lane_virt;
  logic [           VMID_W-1:0] lane_vmid;
  logic [            DOM_W-1:0] lane_domain;
  logic [      `GCR_BANK_W-1:0] lane_bank;
  logic [   `GCR_SET_W_MAX-1:0] lane_set;
  logic                         flush_fence_valid;
  logic [          FENCE_W-1:0] flush_fence;
  logic [            SLOTS-1:0] flush_slot;
  logic                         flush_domain_valid;
  logic [         NDOMAINS-1:0] flush_domains;
  logic [           NBANKS-1:0] mop_valid;
  logic [           NBANKS-1:0] mop_ready;
  logic [     NBANKS*SET_W-1:0] mop_set;
  logic [     NBANKS*SLOTS-1:0] mop_slots;
  logic [     NBANKS*SLOTS-1:0] mop_busy;
  logic [    SLOTS*FENCE_W-1:0] fence_filters;
  logic [            SLOTS-1:0] fence_active;
  logic                         lookup_block;
  logic [           NCORES-1:0] stat_fence;

  gcr_sdn #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS),
      .SET_W   (SET_W)
  ) u_dut (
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
      .fence_drain        (fence_drain),
      .walk_write_wait    (walk_write_wait),
      .dflush_valid       (dflush_valid),
      .dflush_ready       (dflush_ready),
      .dflush_domains     (dflush_domains),
      .switch_valid       (switch_valid),
      .switch_ready       (switch_ready),
      .switch_domain      (switch_domain),
      .key_valid          (key_valid),
      .lane_vpn           (lane_vpn),
      .lane_virt          (lane_virt),
      .lane_vmid          (lane_vmid),
      .lane_domain        (lane_domain),
      .lane_bank          (lane_bank),
      .lane_set           (lane_set),
      .flush_fence_valid  (flush_fence_valid),
      .flush_fence        (flush_fence),
      .flush_slot         (flush_slot),
      .flush_domain_valid (flush_domain_valid),
      .flush_domains      (flush_domains),
      .mop_valid          (mop_valid),
      .mop_ready          (mop_ready),
      .mop_set            (mop_set),
      .mop_slots          (mop_slots),
      .mop_busy           (mop_busy),
      .fence_filters      (fence_filters),
      .fence_active       (fence_active),
      .lookup_block       (lookup_block),
      .stat_fence         (stat_fence)
  );

  // index lane stub: its own placement function of page, indexing vmid and domain
  function automatic logic [`GCR_BANK_W+SET_W-1:0] place(logic [VPN_W-1:0] vpn, logic virt,
                                                         logic [VMID_W-1:0] vmid, int domain);
    logic [VPN_W-1:0] x;
    logic [VMID_W-1:0] vmid_idx;
    vmid_idx = virt ? vmid : '0;
    x = vpn ^ (VPN_W'(vmid_idx) << 7) ^ VPN_W'(domain * 37);
    x = x ^ (x >> 11) ^ (x >> 23);
    return (`GCR_BANK_W+SET_W)'(x);
  endfunction

  always_comb begin
    logic [`GCR_BANK_W+SET_W-1:0] p;
    p = place(lane_vpn, lane_virt, lane_vmid, int'(lane_domain));
    lane_bank = p[`GCR_BANK_W-1:0];
    lane_set = '0;
    lane_set[SET_W-1:0] = p[`GCR_BANK_W+:SET_W];
  end

  // bank stub: an op taken in cycle t is in s1 in t+1, s2 in t+2 and clears in s3 in t+3
  logic [NBANKS*SLOTS-1:0] s1_slots_reg;
  logic [NBANKS*SLOTS-1:0] s2_slots_reg;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NBANKS; b++) begin
      s1_slots_reg[b*SLOTS+:SLOTS] <= (mop_valid[b] && mop_ready[b] && !rst) ?
          mop_slots[b*SLOTS+:SLOTS] : '0;
    end
    s2_slots_reg <= rst ? '0 : s1_slots_reg;
  end

  assign mop_busy = s1_slots_reg | s2_slots_reg;

  // an op offered and not taken keeps its set, and only a scan read may gain slots
  logic [NBANKS-1:0] offered_reg;
  logic [NBANKS*SET_W-1:0] offered_set_reg;
  logic [NBANKS*SLOTS-1:0] offered_slots_reg;

  always @(posedge clk) begin
    if (rst) begin
      offered_reg <= '0;
    end else begin
      for (int b = 0; b < NBANKS; b++) begin
        if (offered_reg[b] && (!mop_valid[b] || mop_set[b*SET_W+:SET_W] !=
            offered_set_reg[b*SET_W+:SET_W] || (mop_slots[b*SLOTS+:SLOTS] &
            offered_slots_reg[b*SLOTS+:SLOTS]) != offered_slots_reg[b*SLOTS+:SLOTS])) begin
          fail($sformatf("bank %0d op changed before the bank took it", b));
        end
      end
      offered_reg <= mop_valid & ~mop_ready;
      offered_set_reg <= mop_set;
      offered_slots_reg <= mop_slots;
    end
  end

  // walker stub: a walk marked by a broadcast with an a/d write outstanding raises its wait
  // in the broadcast cycle and holds it until the write's response, some cycles later; a
  // wait may also be left over from an earlier operation
  logic write_mark;
  int   write_left;

  assign walk_write_wait = (write_left != 0) || (flush_fence_valid && write_mark);

  always_ff @(posedge clk) begin
    if (rst || FIGURES) begin
      write_mark <= 1'b0;
      write_left <= 0;
    end else begin
      write_mark <= $urandom_range(0, 3) == 0;
      if (flush_fence_valid && write_mark) begin
        write_left <= $urandom_range(1, 24);
      end else if (write_left != 0) begin
        write_left <= write_left - 1;
      end else if ($urandom_range(0, 149) == 0) begin
        write_left <= $urandom_range(1, 10);
      end
    end
  end

  // model of the fence ports, per slot (core c has slots c*2 and c*2+1) and per core
  int          st          [SLOTS];
  logic        f_fence     [SLOTS];
  logic [ 1:0] f_type      [SLOTS];
  logic        f_av        [SLOTS];
  logic [VPN_W-1:0] f_vpn  [SLOTS];
  logic        f_asv       [SLOTS];
  logic [ASID_W-1:0] f_asid[SLOTS];
  logic        f_vmv       [SLOTS];
  logic [VMID_W-1:0] f_vmid[SLOTS];
  logic [DOM_W-1:0] f_dom  [SLOTS];
  logic        f_donly     [SLOTS];
  int          f_kind      [SLOTS];
  int          f_accept    [SLOTS];
  int          f_bcast     [SLOTS];
  int          f_left      [SLOTS];
  int          f_last      [SLOTS];
  int          f_drained   [SLOTS];
  int          f_closed    [SLOTS];
  int          f_ready     [SLOTS];
  logic        f_held      [SLOTS];
  logic        f_inherited [SLOTS];
  logic        f_marked    [SLOTS];
  int          f_expect    [SLOTS];
  int          need        [SLOTS][NBANKS][SETS];
  int          ord         [NCORES];
  int          ord_accept  [NCORES];
  logic        ord_alone   [NCORES];
  int          ord_raised  [NCORES];
  logic        done_before [NCORES];
  int          bank_order  [NBANKS];
  logic        last_probe  [NBANKS];
  logic        last_scan_work[NBANKS];
  int          last_fire   [NBANKS];
  int          q_item      [$];
  int          q_slot      [$];
  logic [NDOMAINS-1:0] q_domains[$];
  int          bc_item;
  int          bc_slot;
  logic [NDOMAINS-1:0] bc_domains;
  logic        switch_taken;
  logic        bc_delayed;
  logic        last_write_wait;
  int          cycle;

  // what the run reached
  int          fences_done;
  int          invals_done;
  int          orders_done;
  int          reserved_done;
  int          orders_alone;
  int          orders_waited;
  int          fences_waited;
  int          both_full;
  int          alternations;
  int          probes_seen;
  int          scans_seen;
  int          write_holds;
  int          write_marked_holds;
  int          inherited_holds;
  int          wide_pages;
  int          drain_waits;
  int          done_beside_drain;
  int          closed_on_drain;
  int          closed_on_write;
  int          reports;
  logic        quiesce;
  logic        idle_all;

  // accepted requests and raised dones per core, for the figures
  int          accept_log  [NCORES][$];
  int          done_log    [NCORES][$];

  task automatic fail(string text);
    errors++;
    if (reports < MAX_REPORTS) begin
      $error("sdn env %0d (NCORES %0d NDOMAINS %0d) cycle %0d: %s", ENV_ID, NCORES, NDOMAINS,
             cycle, text);
      reports++;
    end
  endtask

  // no l1 holds a response marked for slot x (l1 l at bit l*SLOTS+x)
  function automatic bit column_low(int x);
    for (int l = 0; l < 2 * NCORES; l++) if (fence_drain[l*SLOTS+x]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < SLOTS; s++) st[s] = ST_IDLE;
    for (int c = 0; c < NCORES; c++) begin
      ord[c] = O_NONE;
      done_before[c] = 1'b0;
    end
    for (int b = 0; b < NBANKS; b++) begin
      bank_order[b] = -1;
      last_probe[b] = 1'b0;
      last_scan_work[b] = 1'b0;
      last_fire[b] = -10;
    end
    q_item.delete();
    q_slot.delete();
    q_domains.delete();
    bc_item = -1;
    bc_delayed = 1'b0;
    switch_taken = 1'b0;
  endtask

  // normalized filter of core c's port request, as the fence table and port rules give it
  task automatic take_fence(int s, int c);
    logic [1:0] raw;
    raw = s_fence_type[c*2+:2];
    f_type[s] = raw[1] ? `GCR_FENCE_GVMA : raw;
    f_av[s] = s_fence_addr_valid[c];
    f_vpn[s] = s_fence_addr[c*VA_W+12+:47];
    f_asv[s] = s_fence_asid_valid[c] && f_type[s] != `GCR_FENCE_GVMA;
    f_asid[s] = s_fence_asid[c*ASID_W+:ASID_W];
    f_vmv[s] = f_type[s] == `GCR_FENCE_VVMA ||
        (f_type[s] == `GCR_FENCE_GVMA && s_fence_vmid_valid[c]);
    f_vmid[s] = s_fence_vmid[c*VMID_W+:VMID_W];
    f_dom[s] = s_fence_domain[c*DOM_W+:DOM_W];
    f_donly[s] = s_fence_domain_only[c];
    case (f_type[s])
      `GCR_FENCE_SFENCE: f_kind[s] = f_av[s] ? K_PROBE : (f_asv[s] ? K_SCAN : K_CLEAR);
      `GCR_FENCE_VVMA: f_kind[s] = f_av[s] ? K_PROBE : K_SCAN;
      default: f_kind[s] = (f_av[s] && f_vmv[s]) ? K_PROBE : (!f_av[s] && f_vmv[s]) ? K_SCAN : K_CLEAR;
    endcase
  endtask

  function automatic string filter_diff(int s, logic [FENCE_W-1:0] filter);
    string text = "";
    if (filter[`GCR_FENCE_TYPE] != f_type[s]) text = {text, " type"};
    if (filter[`GCR_FENCE_AV] != f_av[s]) text = {text, " addr_valid"};
    if (f_av[s] && filter[`GCR_FENCE_VPN] != f_vpn[s]) text = {text, " vpn"};
    if (filter[`GCR_FENCE_ASV] != f_asv[s]) text = {text, " asid_valid"};
    if (f_asv[s] && filter[`GCR_FENCE_ASID] != f_asid[s]) text = {text, " asid"};
    if (filter[`GCR_FENCE_VMV] != f_vmv[s]) text = {text, " vmid_valid"};
    if (f_vmv[s] && filter[`GCR_FENCE_VMID] != f_vmid[s]) text = {text, " vmid"};
    if (filter[`GCR_FENCE_DOM] != f_dom[s]) text = {text, " domain"};
    if (filter[`GCR_FENCE_DONLY] != f_donly[s]) text = {text, " domain_only"};
    return text;
  endfunction

  // set-array work of an operation at its broadcast
  task automatic start_fence(int s);
    logic [`GCR_BANK_W+SET_W-1:0] p;
    f_left[s] = 0;
    f_last[s] = -1000;
    f_drained[s] = -1;
    f_closed[s] = -1;
    f_expect[s] = -1;
    f_held[s] = 1'b0;
    f_marked[s] = walk_write_wait;
    f_inherited[s] = last_write_wait;
    for (int b = 0; b < NBANKS; b++) for (int x = 0; x < SETS; x++) need[s][b][x] = 0;
    if (f_kind[s] == K_PROBE) begin
      for (int d = 0; d < NDOMAINS; d++) begin
        if (key_valid[d] && (!f_donly[s] || int'(f_dom[s]) == d)) begin
          p = place(f_vpn[s], f_type[s] != `GCR_FENCE_SFENCE, f_vmv[s] ? f_vmid[s] : '0, d);
          need[s][p[`GCR_BANK_W-1:0]][p[`GCR_BANK_W+:SET_W]]++;
          f_left[s]++;
        end
      end
      if (f_left[s] > 0 && !lookup_block) fail($sformatf("lookups not held in the broadcast cycle of slot %0d's probes", s));
    end else if (f_kind[s] == K_SCAN) begin
      for (int b = 0; b < NBANKS; b++) for (int x = 0; x < SETS; x++) need[s][b][x] = 1;
      f_left[s] = NBANKS * SETS;
    end
  endtask

  // scan reads or probes still needed at a bank by the running slots
  function automatic bit work_at(int b, int kind);
    for (int s = 0; s < SLOTS; s++) begin
      if (st[s] == ST_RUN && f_kind[s] == kind) begin
        for (int x = 0; x < SETS; x++) if (need[s][b][x] != 0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the monitor runs on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    logic [NCORES-1:0] exp_ready;
    logic [NCORES-1:0] exp_done;
    logic [NCORES-1:0] exp_stat;
    logic [NCORES-1:0] accepted;
    logic exp_dflush_ready;
    logic nothing_waits;
    logic probes_open;
    logic [SLOTS-1:0] slots;
    logic scan_work[NBANKS];
    int probe_slot;
    int shown;
    int op;
    int s;
    string diff;
    logic held;
    logic free;
    logic waits;

    cycle <= cycle + 1;
    if (rst) begin
      if (s_fence_ready != '0 || s_fence_done_valid != '0) fail("ready or done during reset");
      model_reset();
    end else begin
      // a done taken in the cycle before frees the port in this one
      for (int x = 0; x < SLOTS; x++) if (st[x] == ST_TAKEN) st[x] = ST_IDLE;
      for (int c = 0; c < NCORES; c++) if (ord[c] == O_TAKEN) ord[c] = O_NONE;

      // broadcast of the item chosen in the cycle before. a domain flush has no stated
      // broadcast cycle, so it may go out one cycle later than a fence would
      held = (bc_item == I_FLUSH || bc_item == I_SWITCH) && !flush_domain_valid &&
          !flush_fence_valid && !bc_delayed;
      bc_delayed = held;
      if (held) begin
        if (switch_ready) fail("rekey switch taken before its flush");
      end else begin
      if (flush_fence_valid && flush_domain_valid) fail("fence and domain flush broadcast together");
      if (flush_fence_valid != (bc_item == I_FENCE)) begin
        fail($sformatf("fence broadcast %0d, expected %0d", flush_fence_valid, bc_item == I_FENCE));
      end else if (bc_item == I_FENCE) begin
        diff = filter_diff(bc_slot, flush_fence);
        if (flush_slot != SLOTS'(1) << bc_slot) begin
          fail($sformatf("broadcast slot %b, expected slot %0d", flush_slot, bc_slot));
        end
        if (diff != "") fail($sformatf("broadcast filter of slot %0d differs in%s", bc_slot, diff));
        else if (f_av[bc_slot] && f_vpn[bc_slot][46:38] != 9'd0) wide_pages++;
      end
      if (flush_domain_valid != (bc_item == I_FLUSH || bc_item == I_SWITCH)) begin
        fail($sformatf("domain flush broadcast %0d, expected %0d", flush_domain_valid,
                       bc_item == I_FLUSH || bc_item == I_SWITCH));
      end else if (flush_domain_valid && flush_domains != bc_domains) begin
        fail($sformatf("domain flush of %b, expected %b", flush_domains, bc_domains));
      end
      if (switch_ready != (bc_item == I_SWITCH)) fail("rekey switch not taken with its flush");
      if (bc_item == I_SWITCH) switch_taken = 1'b0;
      if (bc_item == I_FENCE) begin
        st[bc_slot] = ST_RUN;
        f_bcast[bc_slot] = cycle;
        start_fence(bc_slot);
      end
      end

      // maintenance ops taken by the banks. a probe taken while the bank's scan has reads
      // left must be followed by a scan read, so that probes cannot hold a scan back
      for (int b = 0; b < NBANKS; b++) scan_work[b] = work_at(b, K_SCAN);
      for (int b = 0; b < NBANKS; b++) begin
        if (mop_valid[b] && mop_ready[b]) begin
          slots = mop_slots[b*SLOTS+:SLOTS];
          probe_slot = -1;
          if (slots == '0) fail($sformatf("bank %0d op without a slot", b));
          for (int x = 0; x < SLOTS; x++) begin
            if (!slots[x]) continue;
            if (st[x] != ST_RUN || f_kind[x] == K_CLEAR) begin
              fail($sformatf("bank %0d op for slot %0d, which runs no probe or scan", b, x));
            end else if (need[x][b][mop_set[b*SET_W+:SET_W]] == 0) begin
              fail($sformatf("bank %0d op at set %0d for slot %0d not needed", b,
                             mop_set[b*SET_W+:SET_W], x));
            end else begin
              need[x][b][mop_set[b*SET_W+:SET_W]]--;
              f_left[x]--;
              f_last[x] = cycle;
              if (f_kind[x] == K_PROBE) probe_slot = x;
            end
          end
          if (probe_slot >= 0) begin
            probes_seen++;
            if ($countones(slots) != 1) fail($sformatf("bank %0d probe shares an op: %b", b, slots));
            if (f_bcast[probe_slot] < bank_order[b]) begin
              fail($sformatf("bank %0d probe of slot %0d (b %0d) after a later operation's probe (b %0d)", b, probe_slot, f_bcast[probe_slot], bank_order[b]));
            end
            bank_order[b] = f_bcast[probe_slot];
            if (last_probe[b] && last_scan_work[b]) begin
              fail($sformatf("bank %0d took two probes in a row while its scan had reads left", b));
            end
          end else if (slots != '0) begin
            scans_seen++;
            if (last_probe[b] && last_fire[b] == cycle - 1 && work_at(b, K_PROBE)) alternations++;
          end
          last_probe[b] = probe_slot >= 0;
          last_scan_work[b] = scan_work[b];
          last_fire[b] = cycle;
        end
      end

      // completion: the cycle after the last op clears in s3, the broadcast's A+3 and a
      // cycle with the slot's own drain column low, and after that the first cycle without a
      // write wait. the columns of other slots do not count. the fill check ends in the
      // cycle after the first two hold, whatever the drain and the write wait
      probes_open = 1'b0;
      for (int x = 0; x < SLOTS; x++) begin
        if (st[x] == ST_RUN) begin
          if (f_closed[x] < 0 && f_left[x] == 0 && cycle >= f_bcast[x] + 2 &&
              cycle >= f_last[x] + 3) begin
            f_closed[x] = cycle + 1;
          end
          if (f_closed[x] == cycle) begin
            if (!column_low(x) && f_drained[x] < 0) closed_on_drain++;
            else if (walk_write_wait && f_expect[x] < 0) closed_on_write++;
          end
          if (f_drained[x] < 0 && cycle >= f_bcast[x] + 2) begin
            if (column_low(x)) f_drained[x] = cycle;
            else if (cycle == f_bcast[x] + 2) drain_waits++;
          end
          if (f_expect[x] < 0 && f_left[x] == 0 && f_drained[x] >= 0) begin
            f_ready[x] = f_last[x] + 3 > f_bcast[x] + 2 ? f_last[x] + 3 : f_bcast[x] + 2;
            if (f_drained[x] > f_ready[x]) f_ready[x] = f_drained[x];
            if (cycle >= f_ready[x]) begin
              if (walk_write_wait) begin
                f_held[x] = 1'b1;
              end else begin
                f_expect[x] = cycle + 1;
                if (f_held[x]) write_holds++;
                if (f_held[x] && f_marked[x]) write_marked_holds++;
                if (f_held[x] && f_inherited[x]) inherited_holds++;
              end
            end
          end
          if (f_kind[x] == K_PROBE && (f_left[x] > 0 || cycle <= f_bcast[x] + 1)) probes_open = 1'b1;
        end
      end
      if (lookup_block && !probes_open) fail("lookups held with no probe to place");

      // a complete FENCE shows done, a complete invalidation frees its slot
      for (int x = 0; x < SLOTS; x++) begin
        if (st[x] == ST_RUN && f_expect[x] >= 0 && cycle >= f_expect[x]) begin
          for (int y = 0; y < SLOTS; y++) begin
            if (y != x && st[y] == ST_RUN && !column_low(y)) begin
              done_beside_drain++;
              break;
            end
          end
          st[x] = f_fence[x] ? ST_SHOWN : ST_IDLE;
          if (!f_fence[x]) invals_done++;
        end
      end

      // done of a core: its FENCE complete with the other slot free, or its ORDER with both
      // slots free
      for (int c = 0; c < NCORES; c++) begin
        shown = -1;
        if (st[c*2] == ST_SHOWN) shown = c*2;
        if (st[c*2+1] == ST_SHOWN) shown = c*2+1;
        exp_done[c] = (shown >= 0 && st[shown^1] == ST_IDLE) ||
            (ord[c] == O_WAIT && st[c*2] == ST_IDLE && st[c*2+1] == ST_IDLE);
        if (shown >= 0 && !exp_done[c] && !f_fence[shown^1]) fences_waited++;
        if (s_fence_done_valid[c] != exp_done[c]) begin
          fail($sformatf("core %0d done %0d, expected %0d (slots %0d %0d, order %0d)", c,
                         s_fence_done_valid[c], exp_done[c], st[c*2], st[c*2+1], ord[c]));
        end
        if (exp_done[c] && !done_before[c]) done_log[c].push_back(cycle);
        done_before[c] = exp_done[c];
        if (exp_done[c] && shown < 0 && ord_raised[c] < 0) begin
          ord_raised[c] = cycle;
          if (cycle > ord_accept[c] + 1) orders_waited++;
          if (ord_alone[c]) begin
            orders_alone++;
            if (cycle > ord_accept[c] + 2) fail($sformatf("core %0d ORDER with nothing in flight done %0d cycles after acceptance", c, cycle - ord_accept[c]));
          end
        end
        if (exp_done[c] && s_fence_done_ready[c]) begin
          if (shown >= 0) begin
            st[shown] = ST_TAKEN;
            fences_done++;
          end else begin
            ord[c] = O_TAKEN;
            orders_done++;
          end
        end
        if (st[c*2] != ST_IDLE && st[c*2+1] != ST_IDLE) both_full++;
      end

      // a running operation's filter is offered to the fill checks until its own work is
      // done, and stays in place until it is complete
      for (int x = 0; x < SLOTS; x++) begin
        if (st[x] == ST_RUN) begin
          if (f_closed[x] < 0 || cycle < f_closed[x]) begin
            if (!fence_active[x]) fail($sformatf("slot %0d not active while it checks fills", x));
          end else if (fence_active[x]) begin
            fail($sformatf("slot %0d active %0d cycles after its probes, scan reads and settling were done",
                           x, cycle - f_closed[x] + 1));
          end
          if (filter_diff(x, fence_filters[x*FENCE_W+:FENCE_W]) != "") begin
            fail($sformatf("running filter of slot %0d differs in%s", x,
                           filter_diff(x, fence_filters[x*FENCE_W+:FENCE_W])));
          end
        end else if (fence_active[x]) begin
          fail($sformatf("slot %0d active while it does not run", x));
        end
      end

      // acceptance: a free slot, no FENCE or ORDER of the core waiting for done, no hold,
      // nothing older waiting for its broadcast, whatever the operation offered
      nothing_waits = (q_item.size() == 0) && !held;
      for (int c = 0; c < NCORES; c++) begin
        free = st[c*2] == ST_IDLE || st[c*2+1] == ST_IDLE;
        waits = ord[c] != O_NONE || (f_fence[c*2] && st[c*2] != ST_IDLE) ||
            (f_fence[c*2+1] && st[c*2+1] != ST_IDLE);
        exp_ready[c] = free && !waits && fence_hold == '0 && !walk_hold && mop_starve == '0 &&
            nothing_waits;
      end
      exp_dflush_ready = nothing_waits;
      if (s_fence_ready != exp_ready) begin
        fail($sformatf("fence ready %b, expected %b", s_fence_ready, exp_ready));
      end
      if (dflush_ready != exp_dflush_ready) fail($sformatf("flush ready %0d, expected %0d",
                                                          dflush_ready, exp_dflush_ready));
      accepted = s_fence_valid & exp_ready;
      exp_stat = '0;
      for (int c = 0; c < NCORES; c++) begin
        if (!accepted[c]) continue;
        op = int'(s_fence_op[c*2+:2]);
        accept_log[c].push_back(cycle);
        if (op == OP_ORDER) begin
          ord[c] = O_WAIT;
          ord_accept[c] = cycle;
          ord_alone[c] = st[c*2] == ST_IDLE && st[c*2+1] == ST_IDLE;
          ord_raised[c] = -1;
        end else begin
          exp_stat[c] = 1'b1;
          if (op == OP_RESERVED) reserved_done++;
          s = st[c*2] == ST_IDLE ? c*2 : c*2+1;
          take_fence(s, c);
          f_fence[s] = op != OP_INVAL;
          f_accept[s] = cycle;
          st[s] = ST_QUEUED;
          q_item.push_back(I_FENCE);
          q_slot.push_back(s);
          q_domains.push_back('0);
        end
      end
      if (stat_fence != exp_stat) fail($sformatf("fence event %b, expected %b", stat_fence, exp_stat));
      if (dflush_valid && exp_dflush_ready) begin
        q_item.push_back(I_FLUSH);
        q_slot.push_back(-1);
        q_domains.push_back(dflush_domains);
      end
      if (switch_valid && !switch_ready && !switch_taken && nothing_waits) begin
        switch_taken = 1'b1;
        q_item.push_back(I_SWITCH);
        q_slot.push_back(-1);
        q_domains.push_back(NDOMAINS'(1) << switch_domain);
      end

      // one broadcast a cycle, in order
      if (!held) bc_item = -1;
      if (!held && q_item.size() != 0) begin
        bc_item = q_item.pop_front();
        bc_slot = q_slot.pop_front();
        bc_domains = q_domains.pop_front();
      end
    end
    last_write_wait = walk_write_wait;

    idle_all = !rst && !(|s_fence_valid) && !dflush_valid && !switch_valid && q_item.size() == 0 &&
        bc_item < 0;
    for (int x = 0; x < SLOTS; x++) if (st[x] != ST_IDLE) idle_all = 1'b0;
    for (int c = 0; c < NCORES; c++) if (ord[c] != O_NONE) idle_all = 1'b0;
  end

  // stimulus
  logic [NCORES-1:0] taken;
  assign taken = s_fence_valid & s_fence_ready;

  function automatic logic [VA_W-1:0] random_addr();
    logic [VA_W-1:0] addr;
    addr = {$urandom, $urandom};
    // few pages, so that operations of different cores share sets, some of them above the
    // Sv48 range
    case ($urandom_range(0, 3))
      0: addr[58:12] = 47'($urandom_range(0, 15));
      1: addr[58:12] = {9'($urandom_range(1, 3)), 34'd0, 4'($urandom_range(0, 15))};
      default: ;
    endcase
    return addr;
  endfunction

  // operation mix of a phase: FENCE only as in release 1.3, a mix of every code, or mostly
  // invalidations with an ORDER now and then
  int mix;
  int rate;

  function automatic logic [1:0] random_op();
    int r = $urandom_range(0, 99);
    case (mix)
      0: return OP_FENCE;
      1: return r < 30 ? OP_FENCE : r < 65 ? OP_INVAL : r < 85 ? OP_ORDER : OP_RESERVED;
      default: return r < 70 ? OP_INVAL : r < 90 ? OP_ORDER : r < 95 ? OP_FENCE : OP_RESERVED;
    endcase
  endfunction

  // requests of the directed cases, and cores that keep sending address operations
  int          req_op      [NCORES][$];
  logic        req_av      [NCORES][$];
  logic [NCORES-1:0] stream;
  int          stream_op   [NCORES];

  // l1 stub of the directed cases: while l1 l holds a response, a broadcast of a core in its
  // match mask marks the response for the broadcast slot until it leaves
  logic [2*NCORES-1:0] l1_holds;
  logic [NCORES-1:0] l1_matches[2*NCORES];

  task automatic present(int c, int op, logic av);
    s_fence_valid[c] <= 1'b1;
    s_fence_op[c*2+:2] <= 2'(op);
    s_fence_type[c*2+:2] <= `GCR_FENCE_SFENCE;
    s_fence_addr[c*VA_W+:VA_W] <= random_addr();
    s_fence_addr_valid[c] <= av;
    s_fence_asid[c*ASID_W+:ASID_W] <= 16'($urandom_range(1, 3));
    s_fence_asid_valid[c] <= !av;
    s_fence_vmid[c*VMID_W+:VMID_W] <= '0;
    s_fence_vmid_valid[c] <= 1'b0;
    s_fence_domain[c*DOM_W+:DOM_W] <= '0;
    s_fence_domain_only[c] <= 1'b0;
  endtask

  always @(posedge clk) begin
    logic start_flush;
    if (rst) begin
      // a fence presented in the first cycle after reset
      s_fence_valid <= FIGURES ? '0 : NCORES'(1);
      s_fence_type[1:0] <= `GCR_FENCE_SFENCE;
      s_fence_op[1:0] <= OP_FENCE;
      s_fence_addr_valid[0] <= 1'b1;
      dflush_valid <= 1'b0;
      switch_valid <= 1'b0;
      fence_hold <= '0;
      walk_hold <= 1'b0;
      mop_starve <= '0;
      fence_drain <= '0;
    end else if (FIGURES) begin
      for (int c = 0; c < NCORES; c++) begin
        if (!s_fence_valid[c] || taken[c]) begin
          if (req_op[c].size() != 0) present(c, req_op[c].pop_front(), req_av[c].pop_front());
          else if (stream[c]) present(c, stream_op[c], 1'b1);
          else s_fence_valid[c] <= 1'b0;
        end
      end
      s_fence_done_ready <= '1;
      mop_ready <= '1;
      for (int l = 0; l < 2 * NCORES; l++) begin
        for (int x = 0; x < SLOTS; x++) begin
          if (!l1_holds[l]) begin
            fence_drain[l*SLOTS+x] <= 1'b0;
          end else if (flush_fence_valid && flush_slot[x] && l1_matches[l][x/2]) begin
            fence_drain[l*SLOTS+x] <= 1'b1;
          end
        end
      end
    end else begin
      for (int c = 0; c < NCORES; c++) begin
        if (!s_fence_valid[c] || taken[c]) begin
          s_fence_valid[c] <= !quiesce && ($urandom_range(0, 99) < rate);
          s_fence_op[c*2+:2] <= random_op();
          s_fence_type[c*2+:2] <= 2'($urandom_range(0, 3));
          s_fence_addr[c*VA_W+:VA_W] <= random_addr();
          s_fence_addr_valid[c] <= $urandom_range(0, 1);
          s_fence_asid[c*ASID_W+:ASID_W] <= 16'($urandom_range(0, 3));
          s_fence_asid_valid[c] <= $urandom_range(0, 1);
          s_fence_vmid[c*VMID_W+:VMID_W] <= 14'($urandom);
          s_fence_vmid_valid[c] <= $urandom_range(0, 1);
          s_fence_domain[c*DOM_W+:DOM_W] <= DOM_W'($urandom_range(0, NDOMAINS - 1));
          s_fence_domain_only[c] <= ($urandom_range(0, 9) < 3);
        end
        s_fence_done_ready[c] <= ($urandom_range(0, 9) < 6);
      end
      for (int l = 0; l < 2 * NCORES; l++) begin
        fence_hold[l] <= ($urandom_range(0, 199) == 0);
        for (int x = 0; x < SLOTS; x++) fence_drain[l*SLOTS+x] <= ($urandom_range(0, 29) == 0);
      end
      walk_hold <= ($urandom_range(0, 49) == 0);
      for (int b = 0; b < `GCR_NBANKS; b++) mop_starve[b] <= ($urandom_range(0, 199) == 0);
      // a flush request and a rekey switch are never raised in one cycle
      start_flush = !switch_valid && !quiesce && $urandom_range(0, 39) == 0;
      if (dflush_valid && !dflush_ready) begin
        dflush_valid <= 1'b1;
      end else if (start_flush) begin
        dflush_valid <= 1'b1;
        dflush_domains <= NDOMAINS'($urandom_range(1, (1 << NDOMAINS) - 1));
      end else begin
        dflush_valid <= 1'b0;
      end
      if (switch_valid && !switch_ready) begin
        switch_valid <= 1'b1;
      end else if (!switch_valid && !dflush_valid && !start_flush && !quiesce &&
                   $urandom_range(0, 59) == 0) begin
        switch_valid <= 1'b1;
        switch_domain <= DOM_W'($urandom_range(0, NDOMAINS - 1));
      end else begin
        switch_valid <= 1'b0;
      end
      mop_ready <= NBANKS'($urandom);
    end
  end

  // directed cases: the latency of the last request of core c, from its acceptance to the
  // first cycle of its done, checked against a figure
  task automatic wait_idle();
    stream <= '0;
    @(posedge clk);
    wait (idle_all);
    repeat (2) @(posedge clk);
    for (int c = 0; c < NCORES; c++) begin
      accept_log[c].delete();
      done_log[c].delete();
    end
  endtask

  // the requests of the case are queued before this is called and none is taken yet
  task automatic measure(string name, int c, int count, int limit);
    int first;
    int latency;
    first = accept_log[c].size();
    wait (accept_log[c].size() >= first + count && done_log[c].size() != 0 &&
          done_log[c][$] > accept_log[c][first+count-1]);
    latency = done_log[c][$] - accept_log[c][first];
    $display("sdn env %0d: %s: %0d cycles (figure %0d)", ENV_ID, name, latency, limit);
    if (latency > limit) fail($sformatf("%s took %0d cycles, figure %0d", name, latency, limit));
  endtask

  // the done of core c comes neither before cycle from nor more than limit cycles after it
  task automatic expect_done(string name, int c, int from, int limit);
    while (done_log[c].size() == 0 && cycle <= from + limit) @(posedge clk);
    if (done_log[c].size() == 0) begin
      fail($sformatf("%s: no done within %0d cycles", name, limit));
    end else begin
      $display("sdn env %0d: %s: %0d cycles", ENV_ID, name, done_log[c][0] - from);
      if (done_log[c][0] < from) fail($sformatf("%s: done %0d cycles early", name, from - done_log[c][0]));
    end
  endtask

  task automatic run_figures();
    key_valid <= '1;
    rate = 0;
    wait_idle();

    // one operation alone
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b1);
    measure("address FENCE alone", 0, 1, 32);
    wait_idle();
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b0);
    measure("ASID-wide FENCE alone", 0, 1, 80);
    wait_idle();
    req_op[0].push_back(OP_ORDER);
    req_av[0].push_back(1'b0);
    measure("ORDER with nothing in flight", 0, 1, 2);
    wait_idle();

    // eight invalidations of one core sent as fast as the port takes them, then an ORDER
    for (int i = 0; i < 8; i++) begin
      req_op[1].push_back(OP_INVAL);
      req_av[1].push_back(1'b1);
    end
    req_op[1].push_back(OP_ORDER);
    req_av[1].push_back(1'b0);
    measure("eight address INVALs and an ORDER", 1, 9, 8 * 16 + 16);
    wait_idle();
    for (int i = 0; i < 8; i++) begin
      req_op[1].push_back(OP_INVAL);
      req_av[1].push_back(1'b0);
    end
    req_op[1].push_back(OP_ORDER);
    req_av[1].push_back(1'b0);
    measure("eight ASID-wide INVALs and an ORDER", 1, 9, 4 * 80);
    wait_idle();

    // one core keeps both slots full of address INVALs while another core sends a FENCE
    stream_op[2] = OP_INVAL;
    stream[2] <= 1'b1;
    repeat (40) @(posedge clk);
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b1);
    measure("address FENCE beside a core full of address INVALs", 0, 1, 32 + 2 * 16);
    repeat (8) @(posedge clk);
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b0);
    measure("ASID-wide FENCE beside a core full of address INVALs", 0, 1, 2 * 64 + 16);
    wait_idle();

    // two cores sending address FENCEs back to back while a third sends an ASID-wide one
    stream_op[2] = OP_FENCE;
    stream_op[3] = OP_FENCE;
    stream[2] <= 1'b1;
    stream[3] <= 1'b1;
    repeat (40) @(posedge clk);
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b0);
    measure("ASID-wide FENCE beside two cores of back-to-back address FENCEs", 0, 1, 2 * 64 + 16);
    wait_idle();

    // l1 3 holds a response that core 1's FENCE marks, so that FENCE waits while core 0's
    // completes and raises done, and it completes once the response leaves. the probes of
    // core 1's FENCE share the banks with core 0's, as in the figures above
    l1_holds[3] <= 1'b1;
    l1_matches[3] <= NCORES'(2);
    req_op[1].push_back(OP_FENCE);
    req_av[1].push_back(1'b1);
    wait (accept_log[1].size() != 0);
    repeat (4) @(posedge clk);
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b1);
    measure("address FENCE beside another slot's held response", 0, 1, 32 + 16);
    repeat (100) @(posedge clk);
    if (done_log[1].size() != 0) fail("FENCE done while its marked response was held");
    if (fence_active[3:2] != '0) fail("FENCE still checks fills while only its held response is left");
    l1_holds[3] <= 1'b0;
    expect_done("FENCE after its marked response left", 1, cycle + 1, 4);
    wait_idle();

    // a slot waits for its own column while another l1 holds a response that no operation
    // marks
    l1_holds[0] <= 1'b1;
    l1_matches[0] <= NCORES'(1);
    l1_holds[5] <= 1'b1;
    l1_matches[5] <= '0;
    req_op[0].push_back(OP_FENCE);
    req_av[0].push_back(1'b1);
    repeat (60) @(posedge clk);
    if (accept_log[0].size() == 0) fail("FENCE beside held responses not accepted");
    if (done_log[0].size() != 0) fail("FENCE done while its marked response was held");
    l1_holds[0] <= 1'b0;
    expect_done("FENCE after its own response left beside an unmarked one", 0, cycle + 1, 4);
    l1_holds[5] <= 1'b0;
    wait_idle();
  endtask

  // phases: keys change only between operations, and one reset lands in the middle of traffic
  initial begin
    int next_phase;
    logic reset_done;
    void'($urandom(seed * 1000 + ENV_ID));
    errors = 0;
    reports = 0;
    cycle = 0;
    fences_done = 0;
    invals_done = 0;
    orders_done = 0;
    reserved_done = 0;
    orders_alone = 0;
    orders_waited = 0;
    fences_waited = 0;
    both_full = 0;
    alternations = 0;
    probes_seen = 0;
    scans_seen = 0;
    write_holds = 0;
    write_marked_holds = 0;
    inherited_holds = 0;
    wide_pages = 0;
    drain_waits = 0;
    done_beside_drain = 0;
    closed_on_drain = 0;
    closed_on_write = 0;
    l1_holds = '0;
    for (int l = 0; l < 2 * NCORES; l++) l1_matches[l] = '0;
    last_write_wait = 1'b0;
    done = 1'b0;
    quiesce = 1'b0;
    mix = 1;
    rate = 20;
    stream = '0;
    for (int c = 0; c < NCORES; c++) stream_op[c] = OP_INVAL;
    for (int x = 0; x < SLOTS; x++) f_fence[x] = 1'b0;
    s_fence_type = '0;
    s_fence_op = '0;
    s_fence_addr = '0;
    s_fence_addr_valid = '0;
    s_fence_asid = '0;
    s_fence_asid_valid = '0;
    s_fence_vmid = '0;
    s_fence_vmid_valid = '0;
    s_fence_domain = '0;
    s_fence_domain_only = '0;
    s_fence_done_ready = '0;
    dflush_domains = '0;
    switch_domain = '0;
    mop_ready = '0;
    key_valid = '0;
    model_reset();

    idle_all = 1'b0;
    rst = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    if (FIGURES) begin
      run_figures();
      if (alternations == 0) fail("no scan read was taken right after a probe with probes left");
      $display("sdn env %0d: %0d fences, %0d invalidations and %0d orders done, %0d scan reads right after a probe, %0d errors",
               ENV_ID, fences_done, invals_done, orders_done, alternations, errors);
      done = 1'b1;
    end else begin
      next_phase = PHASE;
      reset_done = 1'b0;
      while (cycle < CYCLES) begin
        @(posedge clk);
        if (!reset_done && cycle >= RESET_AT) begin
          // keys are cleared by reset too
          reset_done = 1'b1;
          rst <= 1'b1;
          key_valid <= '0;
          repeat (2) @(posedge clk);
          rst <= 1'b0;
        end else if (cycle >= next_phase) begin
          next_phase += PHASE;
          quiesce <= 1'b1;
          wait (idle_all);
          @(posedge clk);
          key_valid <= ($urandom_range(0, 3) == 0) ? '0 :
              ($urandom_range(0, 1) ? {NDOMAINS{1'b1}} : NDOMAINS'($urandom));
          mix = $urandom_range(0, 2);
          rate = mix == 2 ? 60 : 20;
          @(posedge clk);
          quiesce <= 1'b0;
        end
      end
      quiesce <= 1'b1;
      wait (idle_all);
      repeat (4) @(posedge clk);
      if (fences_done < 100 || invals_done < 100 || orders_done < 30 || reserved_done < 20 ||
          probes_seen < 50 || scans_seen < 50) begin
        fail($sformatf("too little traffic: %0d fences, %0d invalidations, %0d orders, %0d of code 3, %0d probes, %0d scan reads",
                       fences_done, invals_done, orders_done, reserved_done, probes_seen, scans_seen));
      end
      if (orders_alone < 5 || orders_waited < 5 || fences_waited < 5 || both_full < 100) begin
        fail($sformatf("too few waits: %0d orders alone, %0d orders and %0d fences waiting for an invalidation, %0d cycles with both slots of a core busy",
                       orders_alone, orders_waited, fences_waited, both_full));
      end
      if (wide_pages < 20) fail($sformatf("only %0d operations broadcast a page number above bit 37", wide_pages));
      if (drain_waits < 20 || done_beside_drain < 20) begin
        fail($sformatf("too few drain cases: %0d slots waiting for their own column, %0d completions beside another slot's column",
                       drain_waits, done_beside_drain));
      end
      if (closed_on_drain < 10 || closed_on_write < 10) begin
        fail($sformatf("too few fill checks ended before completion: %0d beside the slot's own drain, %0d beside a write wait",
                       closed_on_drain, closed_on_write));
      end
      if (write_holds < 20 || write_marked_holds < 10 || inherited_holds < 5) begin
        fail($sformatf("too few completions held by a write wait: %0d, %0d of them marked at the broadcast, %0d up before it",
                       write_holds, write_marked_holds, inherited_holds));
      end
      $display("sdn env %0d: %0d fences (%0d of code 3), %0d invalidations and %0d orders done (%0d alone, %0d waiting), %0d fences waiting for an invalidation, %0d cycles with both slots busy, %0d probes, %0d scan reads (%0d right after a probe), %0d held by a write wait (%0d marked at the broadcast, %0d up before it), %0d wide page numbers, %0d slots waiting for their own drain, %0d completions beside another slot's drain, %0d fill checks ended beside the own drain and %0d beside a write wait, %0d errors",
               ENV_ID, fences_done, reserved_done, invals_done, orders_done, orders_alone, orders_waited, fences_waited, both_full, probes_seen, scans_seen, alternations, write_holds, write_marked_holds, inherited_holds, wide_pages, drain_waits, done_beside_drain, closed_on_drain, closed_on_write, errors);
      done = 1'b1;
    end
  end

endmodule

// the filter compare that the banks and the superpage array apply to entries and fills,
// against the matching rules, with 64 KiB pages and first-stage sizes of every order
module sdn_match_env (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  localparam int FENCE_W = `GCR_FENCE_W;
  localparam int VPN_W = `GCR_VPN_W;
  localparam int SIZE_W = `GCR_SIZE_W;
  localparam int VECTORS = 40000;

  logic [FENCE_W-1:0] fence;
  logic [`GCR_KIND_W-1:0] kind;
  logic [VPN_W-1:0] vpn;
  logic [SIZE_W-1:0] size;
  logic [SIZE_W-1:0] s1size;
  logic [`GCR_ASID_W-1:0] asid;
  logic [`GCR_VMID_W-1:0] vmid;
  logic is_global;
  logic [`GCR_DOM_W-1:0] domain;
  logic match;

  gcr_sdn_match u_match (
      .fence    (fence),
      .kind     (kind),
      .vpn      (vpn),
      .size     (size),
      .s1size   (s1size),
      .asid     (asid),
      .vmid     (vmid),
      .is_global(is_global),
      .domain   (domain),
      .match    (match)
  );

  // page-number bits below a page size
  function automatic int shift_of(logic [SIZE_W-1:0] page_size);
    case (page_size)
      `GCR_SIZE_4K: return 0;
      `GCR_SIZE_64K: return 4;
      `GCR_SIZE_2M: return 9;
      `GCR_SIZE_1G: return 18;
      `GCR_SIZE_512G: return 27;
      default: return 36;
    endcase
  endfunction

  function automatic bit covers(logic [VPN_W-1:0] page, logic [VPN_W-1:0] address,
                                logic [SIZE_W-1:0] page_size);
    return (page >> shift_of(page_size)) == (address >> shift_of(page_size));
  endfunction

  // an entry covers an address under its own size, and a VS entry under HFENCE.VVMA under
  // its first-stage leaf size
  function automatic bit expected();
    bit asid_ok, vmid_eq;
    logic [VPN_W-1:0] address = fence[`GCR_FENCE_VPN];
    if (fence[`GCR_FENCE_DONLY] && domain != fence[`GCR_FENCE_DOM]) return 1'b0;
    asid_ok = !fence[`GCR_FENCE_ASV] || (asid == fence[`GCR_FENCE_ASID] && !is_global);
    vmid_eq = vmid == fence[`GCR_FENCE_VMID];
    case (fence[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE:
      return kind == `GCR_KIND_S && asid_ok &&
          (!fence[`GCR_FENCE_AV] || covers(vpn, address, size));
      `GCR_FENCE_VVMA:
      return kind == `GCR_KIND_VS && vmid_eq && asid_ok &&
          (!fence[`GCR_FENCE_AV] || covers(vpn, address, s1size));
      default:
      return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) &&
          (!fence[`GCR_FENCE_VMV] || vmid_eq) &&
          (!fence[`GCR_FENCE_AV] || kind == `GCR_KIND_VS || covers(vpn, address, size));
    endcase
  endfunction

  // outcomes that must each be seen
  int napot_in_range;
  int napot_outside;
  int small_beside;
  int vs_first_stage;
  int huge_in_range;
  int huge_outside;

  initial begin
    int unsigned state;
    logic [VPN_W-1:0] base;
    errors = 0;
    done = 1'b0;
    napot_in_range = 0;
    napot_outside = 0;
    small_beside = 0;
    vs_first_stage = 0;
    huge_in_range = 0;
    huge_outside = 0;
    @(posedge clk);
    state = $urandom(seed * 4099 + 17);
    for (int i = 0; i < VECTORS; i++) begin
      bit want, address_only;
      logic [VPN_W-1:0] address;
      base = VPN_W'({$urandom(), $urandom()});
      kind = 2'($urandom_range(0, 2));
      size = SIZE_W'($urandom_range(0, 5));
      if ($urandom_range(0, 1) == 0) size = `GCR_SIZE_64K;
      s1size = (kind == `GCR_KIND_VS && $urandom_range(0, 1) == 0) ?
          SIZE_W'($urandom_range(int'(size), 5)) : size;
      vpn = base;
      asid = 16'($urandom_range(1, 3));
      vmid = 14'($urandom_range(1, 3));
      is_global = ($urandom_range(0, 4) == 0);
      domain = 4'($urandom_range(0, 3));
      fence = '0;
      fence[`GCR_FENCE_TYPE] = 2'($urandom_range(0, 3));
      fence[`GCR_FENCE_AV] = ($urandom_range(0, 9) < 8);
      // another page of the entry's 64 KiB range, a page beside it, or an address elsewhere
      case ($urandom_range(0, 3))
        0: fence[`GCR_FENCE_VPN] = base ^ VPN_W'($urandom_range(1, 15));
        1: fence[`GCR_FENCE_VPN] = base ^ (VPN_W'($urandom_range(1, 31)) << 4);
        2: fence[`GCR_FENCE_VPN] = base ^ (VPN_W'(1) << $urandom_range(9, 46));
        default: fence[`GCR_FENCE_VPN] = VPN_W'({$urandom(), $urandom()});
      endcase
      fence[`GCR_FENCE_ASV] = ($urandom_range(0, 1) == 0);
      fence[`GCR_FENCE_ASID] = 16'($urandom_range(1, 3));
      fence[`GCR_FENCE_VMV] = ($urandom_range(0, 1) == 0);
      fence[`GCR_FENCE_VMID] = 14'($urandom_range(1, 3));
      fence[`GCR_FENCE_DOM] = 4'($urandom_range(0, 3));
      fence[`GCR_FENCE_DONLY] = ($urandom_range(0, 2) == 0);
      address = fence[`GCR_FENCE_VPN];
      #1;
      want = expected();
      if (match !== want) begin
        errors++;
        if (errors <= 20)
          $error("sdn match: fence %h kind %0d vpn %h size %0d s1size %0d asid %0d vmid %0d global %0b domain %0d: match %b, expected %b",
                 fence, kind, vpn, size, s1size, asid, vmid, is_global, domain, match, want);
      end
      address_only = fence[`GCR_FENCE_AV] && fence[`GCR_FENCE_TYPE] == `GCR_FENCE_SFENCE &&
          kind == `GCR_KIND_S && !fence[`GCR_FENCE_ASV] && !fence[`GCR_FENCE_DONLY];
      if (address_only && size == `GCR_SIZE_64K && vpn != fence[`GCR_FENCE_VPN]) begin
        if (vpn[VPN_W-1:4] == fence[`GCR_FENCE_VPN] >> 4) begin
          if (match) napot_in_range++;
        end else if (!match) begin
          napot_outside++;
        end
      end
      if (address_only && size == `GCR_SIZE_4K && vpn[VPN_W-1:4] == fence[`GCR_FENCE_VPN] >> 4 &&
          vpn != fence[`GCR_FENCE_VPN] && !match)
        small_beside++;
      // a 256 TiB page against an address in it below bit 36, and against one above it
      if (address_only && size == `GCR_SIZE_256T && vpn != fence[`GCR_FENCE_VPN]) begin
        if (vpn[VPN_W-1:36] == address[VPN_W-1:36]) begin
          if (match && vpn[35:27] != address[35:27]) huge_in_range++;
        end else if (!match) begin
          huge_outside++;
        end
      end
      if (fence[`GCR_FENCE_AV] && fence[`GCR_FENCE_TYPE] == `GCR_FENCE_VVMA &&
          kind == `GCR_KIND_VS && s1size > size && match && !covers(vpn, fence[`GCR_FENCE_VPN], size))
        vs_first_stage++;
      @(posedge clk);
    end
    $display("sdn match: 64 KiB matched in its range %0d, missed outside %0d, 4 KiB missed beside %0d, vs matched under its first-stage size %0d, 256 TiB matched in its range %0d, missed outside %0d",
             napot_in_range, napot_outside, small_beside, vs_first_stage, huge_in_range, huge_outside);
    if (napot_in_range == 0 || napot_outside == 0 || small_beside == 0 || vs_first_stage == 0 ||
        huge_in_range == 0 || huge_outside == 0) begin
      errors++;
      $error("sdn match: some outcome was never seen");
    end
    done = 1'b1;
  end

endmodule

module tb_sdn;

  localparam int NENVS = 3;
  localparam int WATCHDOG_CYCLES = 100000;

  logic        clk;
  int unsigned seed;
  logic        done   [NENVS];
  int          errors [NENVS];
  int          cycles;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sdn_env #(
      .NCORES  (3),
      .NDOMAINS(4),
      .SET_W   (3),
      .ENV_ID  (0)
  ) u_env0 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  logic match_done;
  int   match_errors;

  sdn_match_env u_match_env (
      .clk   (clk),
      .seed  (seed),
      .done  (match_done),
      .errors(match_errors)
  );

  sdn_env #(
      .NCORES  (4),
      .NDOMAINS(5),
      .SET_W   (2),
      .ENV_ID  (1)
  ) u_env1 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[1]),
      .errors(errors[1])
  );

  // the default size, for the latency figures
  sdn_env #(
      .NCORES  (8),
      .NDOMAINS(16),
      .SET_W   (6),
      .ENV_ID  (2),
      .FIGURES (1'b1)
  ) u_env2 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[2]),
      .errors(errors[2])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    int total;
    cycles = 0;
    wait (done[0] && done[1] && done[2] && match_done);
    total = match_errors;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
