`include "gcr_defs.vh"

module tb_l2sp_case #(
    parameter int SP_ENTRIES = 128,
    parameter int L2_WAYS = 8,
    parameter int NDOMAINS = 16,
    parameter int CASE_ID = 0,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    input  int   seed,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int PORTS = `GCR_NBANKS;
  localparam int EW = `GCR_L2E_W;
  localparam int GROUP_SIZE = SP_ENTRIES / L2_WAYS;
  localparam int SW = `GCR_SIZE_W;
  localparam int FW = `GCR_FENCE_W;

  // dut
  logic                         rst;
  logic [            PORTS-1:0] cmp_valid;
  logic [ PORTS*`GCR_VPN_W-1:0] cmp_vpn;
  logic [PORTS*`GCR_KIND_W-1:0] cmp_kind;
  logic [PORTS*`GCR_ASID_W-1:0] cmp_asid;
  logic [PORTS*`GCR_VMID_W-1:0] cmp_vmid;
  logic [ PORTS*`GCR_DOM_W-1:0] cmp_domain;
  logic [            PORTS-1:0] cmp_hit;
  logic [         PORTS*EW-1:0] cmp_entry;
  logic [PORTS*`GCR_SIZE_W-1:0] cmp_size;
  logic                         wr_valid;
  logic [               EW-1:0] wr_entry;
  logic [      `GCR_KIND_W-1:0] wr_kind;
  logic [      `GCR_SIZE_W-1:0] wr_size;
  logic [       `GCR_DOM_W-1:0] wr_domain;
  logic [          L2_WAYS-1:0] wr_mask;
  logic                         wr_written;
  logic                         wr_dropped;
  logic                         wr_full;
  logic                         flush_domain_valid;
  logic [         NDOMAINS-1:0] flush_domains;
  logic                         flush_fence_valid;
  logic [               FW-1:0] flush_fence;

  gcr_l2sp #(
      .SP_ENTRIES(SP_ENTRIES),
      .L2_WAYS   (L2_WAYS),
      .NDOMAINS  (NDOMAINS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .cmp_valid         (cmp_valid),
      .cmp_vpn           (cmp_vpn),
      .cmp_kind          (cmp_kind),
      .cmp_asid          (cmp_asid),
      .cmp_vmid          (cmp_vmid),
      .cmp_domain        (cmp_domain),
      .cmp_hit           (cmp_hit),
      .cmp_entry         (cmp_entry),
      .cmp_size          (cmp_size),
      .wr_valid          (wr_valid),
      .wr_entry          (wr_entry),
      .wr_kind           (wr_kind),
      .wr_size           (wr_size),
      .wr_domain         (wr_domain),
      .wr_mask           (wr_mask),
      .wr_written        (wr_written),
      .wr_dropped        (wr_dropped),
      .wr_full           (wr_full),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence)
  );

  // reference model: entries, replacement pointers, results due next cycle
  typedef struct {
    bit                     valid;
    logic [EW-1:0]          entry;
    logic [`GCR_KIND_W-1:0] kind;
    logic [`GCR_SIZE_W-1:0] size;
    logic [`GCR_DOM_W-1:0]  domain;
  } slot_t;

  slot_t          model             [SP_ENTRIES];
  int             pointer           [  NDOMAINS];
  bit             due_hit           [     PORTS];
  logic  [EW-1:0] due_entry         [     PORTS];
  logic  [SW-1:0] due_size          [     PORTS];
  bit             reset_seen = 1'b0;

  // event counts, every one must be seen
  int             hits;
  int             misses;
  int             written_free;
  int             written_own;
  // entries replaced by a newer write that overlaps them: larger, equal, smaller than it
  int             replaced_larger;
  int             replaced_equal;
  int             replaced_smaller;
  int             dropped_full;
  int             dropped_flush;
  // writes dropped by a flush or fence that would have found no room either
  int             killed_without_room;
  int             flushed_entries;
  int             resets;
  int             fenced_entries;
  int             dropped_fence;
  // the two largest sizes: hits from outside the next smaller page, and fence removals
  int             hits_256t_far;
  int             hits_512g_far;
  int             fenced_256t;
  int             fenced_512g;

  function automatic bit global_of(logic [EW-1:0] entry);
    logic [`GCR_S1PERM_W-1:0] perm = entry[`GCR_L2E_S1PERM];
    return perm[`GCR_S1_G];
  endfunction

  // page-number bits below a page size
  function automatic int shift_of(logic [SW-1:0] size);
    case (size)
      `GCR_SIZE_4K: return 0;
      `GCR_SIZE_64K: return 4;
      `GCR_SIZE_2M: return 9;
      `GCR_SIZE_1G: return 18;
      `GCR_SIZE_512G: return 27;
      default: return 36;
    endcase
  endfunction

  function automatic bit page_same(logic [`GCR_VPN_W-1:0] a, logic [`GCR_VPN_W-1:0] b,
                                   logic [SW-1:0] size);
    return (a >> shift_of(size)) == (b >> shift_of(size));
  endfunction

  // the first-stage size kept in an entry: code 0 is the entry's own size
  function automatic logic [SW-1:0] s1_size(logic [EW-1:0] entry, logic [SW-1:0] size);
    logic [`GCR_S1CODE_W-1:0] code = entry[`GCR_L2E_S1SIZE];
    return (code == `GCR_S1CODE_OWN) ? size : SW'(code) + SW'(1);
  endfunction

  // the fence matching rules of the interface specification
  function automatic bit fence_hits(slot_t s, logic [FW-1:0] f);
    logic [`GCR_VPN_W-1:0] address = f[`GCR_FENCE_VPN];
    bit asid_ok, vmid_eq;
    if (!s.valid) return 1'b0;
    if (f[`GCR_FENCE_DONLY] && s.domain != f[`GCR_FENCE_DOM]) return 1'b0;
    asid_ok = !f[`GCR_FENCE_ASV] ||
        (s.entry[`GCR_L2E_ASID] == f[`GCR_FENCE_ASID] && !global_of(s.entry));
    vmid_eq = s.entry[`GCR_L2E_VMID] == f[`GCR_FENCE_VMID];
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE:
      return s.kind == `GCR_KIND_S && asid_ok &&
          (!f[`GCR_FENCE_AV] || page_same(s.entry[`GCR_L2E_VPN], address, s.size));
      `GCR_FENCE_VVMA:
      return s.kind == `GCR_KIND_VS && vmid_eq && asid_ok &&
          (!f[`GCR_FENCE_AV] || page_same(s.entry[`GCR_L2E_VPN], address, s1_size(s.entry, s.size)));
      default:
      return (s.kind == `GCR_KIND_VS || s.kind == `GCR_KIND_G) &&
          (!f[`GCR_FENCE_VMV] || vmid_eq) && (!f[`GCR_FENCE_AV] || s.kind == `GCR_KIND_VS ||
          page_same(s.entry[`GCR_L2E_VPN], address, s.size));
    endcase
  endfunction

  function automatic bit fencing(slot_t s);
    return flush_fence_valid && fence_hits(s, flush_fence);
  endfunction

  function automatic bit lookup_hits(slot_t s, logic [`GCR_VPN_W-1:0] vpn, logic [1:0] kind,
                                     logic [15:0] asid, logic [13:0] vmid, logic [3:0] domain);
    if (!s.valid || s.kind != kind || s.domain != domain) return 1'b0;
    if (kind != `GCR_KIND_S && s.entry[`GCR_L2E_VMID] != vmid) return 1'b0;
    if (kind != `GCR_KIND_G && !global_of(s.entry) && s.entry[`GCR_L2E_ASID] != asid) return 1'b0;
    return page_same(s.entry[`GCR_L2E_VPN], vpn, s.size);
  endfunction

  function automatic bit flushing(logic [3:0] domain);
    return flush_domain_valid && int'(domain) < NDOMAINS && flush_domains[domain];
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("l2sp case %0d (%0d entries, %0d ways, %0d domains) at %0t: %s", CASE_ID, SP_ENTRIES,
           L2_WAYS, NDOMAINS, $time, what);
  endtask

  // checks against the model and its update, on the inputs sampled at each edge
  always @(posedge clk) begin
    if (start && !done) begin
      bit exp_written;
      bit exp_full;
      bit room;
      int victim;
      bit overlaps[SP_ENTRIES];

      // registered compare results, defined from the first reset edge on
      for (int b = 0; b < PORTS && reset_seen; b++) begin
        if (cmp_hit[b] !== due_hit[b]) begin
          fail($sformatf("port %0d hit %b, expected %b", b, cmp_hit[b], due_hit[b]));
        end else if (due_hit[b]) begin
          if (cmp_entry[b*EW+:EW] !== due_entry[b]) begin
            fail($sformatf("port %0d entry %h, expected %h", b, cmp_entry[b*EW+:EW], due_entry[b]));
          end
          if (cmp_size[b*SW+:SW] !== due_size[b]) begin
            fail($sformatf("port %0d size %0d, expected %0d", b, cmp_size[b*SW+:SW], due_size[b]));
          end
        end
      end

      // lookups of this cycle see the array before the write and after the flush and fence
      for (int b = 0; b < PORTS; b++) begin
        int found;
        found = 0;
        due_hit[b] = 1'b0;
        if (!rst && cmp_valid[b]) begin
          for (int e = 0; e < SP_ENTRIES; e++) begin
            if (!flushing(
                    model[e].domain
                ) && !fencing(
                    model[e]
                ) && lookup_hits(
                    model[e],
                    cmp_vpn[b*`GCR_VPN_W+:`GCR_VPN_W],
                    cmp_kind[b*2+:2],
                    cmp_asid[b*16+:16],
                    cmp_vmid[b*14+:14],
                    cmp_domain[b*4+:4]
                )) begin
              logic [`GCR_VPN_W-1:0] apart;
              apart = model[e].entry[`GCR_L2E_VPN] ^ cmp_vpn[b*`GCR_VPN_W+:`GCR_VPN_W];
              if (model[e].size == `GCR_SIZE_256T && (apart >> 27) != 0) hits_256t_far++;
              if (model[e].size == `GCR_SIZE_512G && (apart >> 18) != 0) hits_512g_far++;
              found++;
              due_hit[b]   = 1'b1;
              due_entry[b] = model[e].entry;
              due_size[b]  = model[e].size;
            end
          end
          if (found > 1) fail($sformatf("model holds %0d entries for one lookup", found));
          if (found > 0) hits++;
          else misses++;
        end
      end

      // The write: it replaces every entry of its domain that it overlaps under the larger of
      // the two sizes, and takes the lowest free or replaced entry of its groups, else its own
      // next entry from the pointer.
      exp_written = 1'b0;
      exp_full = 1'b0;
      victim = -1;
      for (int e = 0; e < SP_ENTRIES; e++) overlaps[e] = 1'b0;
      if (!rst && wr_valid) begin
        slot_t incoming;
        incoming.valid  = 1'b1;
        incoming.entry  = wr_entry;
        incoming.kind   = wr_kind;
        incoming.size   = wr_size;
        incoming.domain = wr_domain;
        for (int e = 0; e < SP_ENTRIES; e++) begin
          logic [SW-1:0] larger;
          larger = (model[e].size > wr_size) ? model[e].size : wr_size;
          if (model[e].valid && model[e].kind == wr_kind && model[e].domain == wr_domain &&
              (wr_kind == `GCR_KIND_S || model[e].entry[`GCR_L2E_VMID] == wr_entry[`GCR_L2E_VMID]) &&
              (wr_kind == `GCR_KIND_G || global_of(
                  model[e].entry
              ) || global_of(
                  wr_entry
              ) || model[e].entry[`GCR_L2E_ASID] == wr_entry[`GCR_L2E_ASID]) && page_same(
                  model[e].entry[`GCR_L2E_VPN], wr_entry[`GCR_L2E_VPN], larger
              )) begin
            overlaps[e] = 1'b1;
          end
        end

        // room in the writer's groups, a free entry or one of its own domain
        room = 1'b0;
        for (int e = 0; e < SP_ENTRIES; e++) begin
          if (wr_mask[e/GROUP_SIZE] && (!model[e].valid || model[e].domain == wr_domain)) begin
            room = 1'b1;
          end
        end

        if (int'(wr_domain) >= NDOMAINS || flushing(wr_domain)) begin
          dropped_flush++;
          if (!room) killed_without_room++;
        end else if (fencing(incoming)) begin
          // the fence of this cycle matches the write, which the bank could not see
          dropped_fence++;
          if (!room) killed_without_room++;
        end else begin
          for (int e = SP_ENTRIES - 1; e >= 0; e--) begin
            if ((!model[e].valid || overlaps[e]) && wr_mask[e/GROUP_SIZE]) victim = e;
          end
          if (victim >= 0) begin
            written_free++;
          end else begin
            for (int i = 0; i < SP_ENTRIES && victim < 0; i++) begin
              int e;
              e = (pointer[wr_domain] + i) % SP_ENTRIES;
              if (model[e].valid && model[e].domain == wr_domain && wr_mask[e/GROUP_SIZE]) begin
                victim = e;
              end
            end
            if (victim >= 0) begin
              written_own++;
              pointer[wr_domain] = (victim + 1) % SP_ENTRIES;
            end else begin
              dropped_full++;
              exp_full = 1'b1;
            end
          end
        end
        exp_written = (victim >= 0);
        if (victim >= 0 && model[victim].valid && model[victim].domain != wr_domain) begin
          fail("model evicted another domain's entry");
        end
        if (victim >= 0) begin
          for (int e = 0; e < SP_ENTRIES; e++) begin
            if (overlaps[e]) begin
              if (model[e].domain != wr_domain) fail("model replaced another domain's entry");
              if (model[e].size > wr_size) replaced_larger++;
              else if (model[e].size == wr_size) replaced_equal++;
              else replaced_smaller++;
              model[e].valid = 1'b0;
            end
          end
          // flush and fence first, the written entry survives them
          for (int e = 0; e < SP_ENTRIES; e++) begin
            if (model[e].valid && flushing(model[e].domain)) begin
              model[e].valid = 1'b0;
              flushed_entries++;
            end else if (fencing(model[e])) begin
              if (model[e].size == `GCR_SIZE_256T) fenced_256t++;
              if (model[e].size == `GCR_SIZE_512G) fenced_512g++;
              model[e].valid = 1'b0;
              fenced_entries++;
            end
          end
          model[victim] = incoming;
        end
      end
      if (wr_written !== exp_written || wr_dropped !== (wr_valid && !exp_written)) begin
        fail($sformatf(
             "write result written %b dropped %b, expected written %b",
             wr_written,
             wr_dropped,
             exp_written
             ));
      end

      // only a write without room is a drop of its domain, not one a flush or fence took
      if (!rst && wr_full !== exp_full) begin
        fail($sformatf("write full %b, expected %b", wr_full, exp_full));
      end

      // flush and fence
      for (int e = 0; e < SP_ENTRIES; e++) begin
        if (model[e].valid && flushing(model[e].domain)) begin
          model[e].valid = 1'b0;
          flushed_entries++;
        end else if (fencing(model[e])) begin
          if (model[e].size == `GCR_SIZE_256T) fenced_256t++;
          if (model[e].size == `GCR_SIZE_512G) fenced_512g++;
          model[e].valid = 1'b0;
          fenced_entries++;
        end
      end

      // reset
      if (rst) begin
        reset_seen = 1'b1;
        for (int e = 0; e < SP_ENTRIES; e++) model[e].valid = 1'b0;
        for (int d = 0; d < NDOMAINS; d++) pointer[d] = 0;
        for (int b = 0; b < PORTS; b++) due_hit[b] = 1'b0;
      end
    end
  end

  // stimulus, driven on the falling edge
  logic [L2_WAYS-1:0] domain_mask[NDOMAINS];
  logic [       10:0] vpn_top    [       4];
  logic [        8:0] vpn_upper  [       4];
  logic [        8:0] vpn_mid    [       4];
  logic [        8:0] vpn_low    [       4];

  function automatic logic [`GCR_VPN_W-1:0] random_vpn();
    return {
      vpn_top[$urandom_range(0, 3)],
      vpn_upper[$urandom_range(0, 3)],
      vpn_mid[$urandom_range(0, 3)],
      vpn_low[$urandom_range(0, 3)],
      9'($urandom())
    };
  endfunction

  function automatic logic [L2_WAYS-1:0] random_mask();
    logic [L2_WAYS-1:0] m = '0;
    int pick = $urandom_range(0, 9);
    if (pick < 3) return '1;
    for (int w = 0; w < L2_WAYS; w++) m[w] = ($urandom_range(0, 2) == 0);
    return m;
  endfunction

  // one write: sizes above 4K, fields from small pools so that they collide
  task automatic drive_write();
    logic [EW-1:0] entry;
    entry = EW'({$urandom(), $urandom(), $urandom(), $urandom()});
    entry[`GCR_L2E_VPN] = random_vpn();
    entry[`GCR_L2E_S1SIZE] = `GCR_S1CODE_W'($urandom_range(0, 4));
    entry[`GCR_L2E_ASID] = 16'($urandom_range(1, 3));
    entry[`GCR_L2E_VMID] = 14'($urandom_range(1, 3));
    entry[`GCR_L2E_S1PERM] = 7'($urandom()) & ~(7'(1) << `GCR_S1_G);
    if ($urandom_range(0, 4) == 0) entry[`GCR_L2E_S1PERM] |= 7'(1) << `GCR_S1_G;
    wr_valid  = 1'b1;
    wr_entry  = entry;
    wr_kind   = 2'($urandom_range(0, 2));
    wr_size   = SW'($urandom_range(`GCR_SIZE_2M, `GCR_SIZE_256T));
    wr_domain = 4'($urandom_range(0, NDOMAINS - 1));
    if (NDOMAINS < 16 && $urandom_range(0, 49) == 0) wr_domain = 4'($urandom_range(NDOMAINS, 15));
    wr_mask = domain_mask[wr_domain%NDOMAINS];
  endtask

  // one lookup, mostly aimed at a model entry
  task automatic drive_lookup(int b);
    logic [`GCR_VPN_W-1:0] vpn = random_vpn();
    logic [1:0] kind = 2'($urandom_range(0, 2));
    logic [15:0] asid = 16'($urandom_range(1, 3));
    logic [13:0] vmid = 14'($urandom_range(1, 3));
    logic [3:0] domain = 4'($urandom_range(0, NDOMAINS - 1));
    int e = $urandom_range(0, SP_ENTRIES - 1);
    if ($urandom_range(0, 9) < 7 && model[e].valid) begin
      logic [`GCR_VPN_W-1:0] low = (47'd1 << shift_of(model[e].size)) - 1;
      logic [`GCR_VPN_W-1:0] offset_bits = `GCR_VPN_W'($urandom()) & low;
      vpn = model[e].entry[`GCR_L2E_VPN] & ~low | offset_bits;
      kind = model[e].kind;
      domain = model[e].domain;
      vmid = model[e].entry[`GCR_L2E_VMID];
      if ($urandom_range(0, 3) != 0) asid = model[e].entry[`GCR_L2E_ASID];
      if ($urandom_range(0, 9) == 0) vmid = vmid ^ 14'd1;
    end
    cmp_valid[b] = 1'b1;
    cmp_vpn[b*`GCR_VPN_W+:`GCR_VPN_W] = vpn;
    cmp_kind[b*2+:2] = kind;
    cmp_asid[b*16+:16] = asid;
    cmp_vmid[b*14+:14] = vmid;
    cmp_domain[b*4+:4] = domain;
  endtask

  task automatic drive_idle();
    cmp_valid = '0;
    cmp_vpn = '0;
    cmp_kind = '0;
    cmp_asid = '0;
    cmp_vmid = '0;
    cmp_domain = '0;
    wr_valid = 1'b0;
    wr_entry = '0;
    wr_kind = '0;
    wr_size = '0;
    wr_domain = '0;
    wr_mask = '0;
    flush_domain_valid = 1'b0;
    flush_domains = '0;
    flush_fence_valid = 1'b0;
    flush_fence = '0;
  endtask

  // One fence broadcast, mostly aimed at a model entry: an address inside the entry's page or
  // 2 MiB beside it, and the entry's ASID, VMID and domain or others.
  task automatic drive_fence();
    logic [FW-1:0] f;
    int e = $urandom_range(0, SP_ENTRIES - 1);
    int ftype = $urandom_range(0, 3);
    f = '0;
    f[`GCR_FENCE_TYPE] = 2'(ftype);
    f[`GCR_FENCE_AV] = ($urandom_range(0, 9) < 7);
    f[`GCR_FENCE_VPN] = random_vpn();
    f[`GCR_FENCE_ASV] = ftype < 2 && $urandom_range(0, 1) == 0;
    f[`GCR_FENCE_ASID] = 16'($urandom_range(1, 3));
    f[`GCR_FENCE_VMV] = ftype == 1 || (ftype >= 2 && $urandom_range(0, 1) == 0);
    f[`GCR_FENCE_VMID] = 14'($urandom_range(1, 3));
    f[`GCR_FENCE_DOM] = 4'($urandom_range(0, NDOMAINS - 1));
    f[`GCR_FENCE_DONLY] = $urandom_range(0, 2) == 0;
    if (model[e].valid && $urandom_range(0, 3) != 0) begin
      logic [`GCR_VPN_W-1:0] low = (47'd1 << shift_of(model[e].size)) - 1;
      f[`GCR_FENCE_VPN] = model[e].entry[`GCR_L2E_VPN] & ~low | (`GCR_VPN_W'($urandom()) & low);
      if ($urandom_range(0, 3) == 0) f[`GCR_FENCE_VPN] = f[`GCR_FENCE_VPN] ^ (47'd1 << 9);
      if ($urandom_range(0, 1) == 0) f[`GCR_FENCE_ASID] = model[e].entry[`GCR_L2E_ASID];
      if ($urandom_range(0, 1) == 0) f[`GCR_FENCE_VMID] = model[e].entry[`GCR_L2E_VMID];
      if ($urandom_range(0, 1) == 0) f[`GCR_FENCE_DOM] = model[e].domain;
    end
    flush_fence_valid = 1'b1;
    flush_fence = f;
  endtask

  // random traffic for one cycle; a mask change flushes the domain, as the register file does
  task automatic drive_cycle(int write_percent, bit all_ports);
    drive_idle();
    for (int b = 0; b < PORTS; b++) if (all_ports || $urandom_range(0, 9) < 6) drive_lookup(b);
    if ($urandom_range(0, 99) < write_percent) drive_write();
    if ($urandom_range(0, 99) < 3) drive_fence();
    if ($urandom_range(0, 99) < 2) begin
      int d = $urandom_range(0, NDOMAINS - 1);
      flush_domain_valid = 1'b1;
      flush_domains[d]   = 1'b1;
      if ($urandom_range(0, 3) == 0) flush_domains = NDOMAINS'($urandom());
      if ($urandom_range(0, 1) == 0) domain_mask[d] = random_mask();
    end
  endtask

  initial begin
    int unsigned dummy;
    errors = 0;
    done = 1'b0;
    rst = 1'b1;
    drive_idle();
    for (int b = 0; b < PORTS; b++) due_hit[b] = 1'b0;
    for (int e = 0; e < SP_ENTRIES; e++) model[e].valid = 1'b0;
    for (int d = 0; d < NDOMAINS; d++) pointer[d] = 0;
    wait (start);
    dummy = $urandom(seed * 7919 + CASE_ID);
    for (int i = 0; i < 4; i++) begin
      vpn_top[i] = 11'($urandom());
      vpn_upper[i] = 9'($urandom());
      vpn_mid[i] = 9'($urandom());
      vpn_low[i] = 9'($urandom());
    end
    for (int d = 0; d < NDOMAINS; d++) domain_mask[d] = random_mask();

    // reset with traffic on every port; the first cycle after it accesses every port
    repeat (3) begin
      @(negedge clk);
      drive_cycle(100, 1'b1);
    end
    rst = 1'b0;
    resets++;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive_cycle((cycle % 2000 < 1000) ? 60 : 20, cycle == 0);

      // reset in mid-traffic, two cycles long
      if (cycle == CYCLES / 2) begin
        rst = 1'b1;
        @(negedge clk);
        drive_cycle(100, 1'b1);
        @(negedge clk);
        drive_cycle(100, 1'b1);
        rst = 1'b0;
        resets++;
        @(negedge clk);
        drive_cycle(100, 1'b1);
      end
    end

    @(negedge clk);
    drive_idle();
    @(negedge clk);
    @(negedge clk);
    $display(
        "l2sp case %0d: hits %0d (far 256T %0d 512G %0d) misses %0d written free %0d own %0d replaced larger %0d equal %0d smaller %0d dropped full %0d flush %0d fence %0d killed without room %0d flushed %0d fenced %0d (256T %0d 512G %0d) resets %0d",
        CASE_ID, hits, hits_256t_far, hits_512g_far, misses, written_free, written_own, replaced_larger, replaced_equal,
        replaced_smaller, dropped_full, dropped_flush, dropped_fence, killed_without_room,
        flushed_entries, fenced_entries, fenced_256t, fenced_512g, resets);
    if (hits == 0 || misses == 0 || written_free == 0 || written_own == 0 ||
        replaced_larger == 0 || replaced_equal == 0 || replaced_smaller == 0 ||
        dropped_full == 0 || flushed_entries == 0 || fenced_entries == 0 ||
        dropped_fence == 0 || hits_256t_far == 0 || hits_512g_far == 0 || fenced_256t == 0 ||
        fenced_512g == 0) begin
      fail("some event was never exercised");
    end
    done = 1'b1;
  end

endmodule
