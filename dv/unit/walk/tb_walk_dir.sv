`include "gcr_defs.vh"

// Directed walker cases on hand-built page tables. Every expected result and
// read sequence comes from the reference walk below, written from the
// privileged specification and the interface specification.
module tb_walk_dir #(
  parameter int NWALKERS    = 2,
  parameter int NDOMAINS    = 16,
  parameter int PWC_ENTRIES = 12,
  parameter int CASE_ID     = 0
) (
  input  logic clk,
  input  int   only_case,
  input  logic start,
  output logic done,
  output int   errors
);

  localparam int NW = NWALKERS;
  localparam int QUOTA = (PWC_ENTRIES / NDOMAINS < 1) ? 1 : PWC_ENTRIES / NDOMAINS;

  localparam int ST_OK = 0;
  localparam int ST_PF = 1;
  localparam int ST_GPF = 2;
  localparam int ST_AF = 3;
  localparam int KIND_S = 0;
  localparam int KIND_VS = 1;
  localparam int KIND_G = 2;
  localparam int V = 0, R = 1, W = 2, X = 3, U = 4, G = 5, A = 6, D = 7, N = 63;

  // page sizes, smallest first; a bare g stage has no leaf and counts as larger than all
  localparam int SZ_4K = 0;
  localparam int SZ_64K = 1;
  localparam int SZ_2M = 2;
  localparam int SZ_1G = 3;
  localparam int SZ_512G = 4;
  localparam int SZ_BARE = 7;

  // leaf flags
  localparam logic [7:0] F_PTR = 8'h01;
  localparam logic [7:0] F_DATA = 8'hcf;  // V R W X A D
  localparam logic [7:0] F_GDATA = 8'hdf;  // V R W X U A D
  localparam logic [7:0] F_GXONLY = 8'h59;  // V X U A

  // same bit order as a walk result
  typedef struct packed {
    logic        uretry;
    logic        abit;
    logic        implw;
    logic        s1valid;
    logic        implicit;
    logic [46:0] gpage;
    logic [5:0]  gperm;
    logic [6:0]  s1perm;
    logic [2:0]  s1size;
    logic [2:0]  size;
    logic [43:0] ppn;
    logic [1:0]  status;
  } res_t;

  // a walk context: mode 0 is Bare, 1 is Sv39 (x4), 2 is Sv48 (x4)
  typedef struct {
    int          kind;
    int          dom;
    logic [15:0] asid;
    logic [13:0] vmid;
    int          s1mode;
    int          gmode;
    logic [43:0] s1root;
    logic [43:0] groot;
  } ctx_t;

  typedef logic [55:0] addr_q[$];

  // ---------------------------------------------------------------------
  // dut
  logic                      rst;
  logic [NW-1:0]             s_walk_valid;
  logic [NW-1:0]             s_walk_ready;
  logic [NW*`GCR_WREQ_W-1:0] s_walk_req;
  logic [NW-1:0]             m_wres_valid;
  logic [NW-1:0]             m_wres_ready;
  logic [NW*`GCR_WRES_W-1:0] m_wres;
  logic                      arvalid;
  logic                      arready;
  logic [2:0]                arid;
  logic [55:0]               araddr;
  logic [7:0]                arlen;
  logic [2:0]                arsize;
  logic [1:0]                arburst;
  logic [2:0]                arprot;
  logic                      arlock;
  logic                      awvalid;
  logic                      wvalid;
  logic                      rvalid;
  logic                      rready;
  logic [2:0]                rid;
  logic [63:0]               rdata;
  logic [1:0]                rresp;
  logic                      fence_valid;
  logic [`GCR_FENCE_W-1:0]   fence;
  logic                      dflush_valid;
  logic [NDOMAINS-1:0]       dflush;
  logic                      walk_hold;
  logic [NW-1:0]             stat_walk;
  logic [NW*`GCR_DOM_W-1:0]  stat_walk_domain;
  logic                      stat_pte;
  logic [`GCR_DOM_W-1:0]     stat_pte_domain;

  gcr_walkers #(
    .NWALKERS   (NWALKERS),
    .NDOMAINS   (NDOMAINS),
    .PWC_ENTRIES(PWC_ENTRIES)
  ) u_dut (
    .clk               (clk),
    .rst               (rst),
    .s_walk_valid      (s_walk_valid),
    .s_walk_ready      (s_walk_ready),
    .s_walk_req        (s_walk_req),
    .m_wres_valid      (m_wres_valid),
    .m_wres_ready      (m_wres_ready),
    .m_wres            (m_wres),
    .m_axi_arvalid     (arvalid),
    .m_axi_arready     (arready),
    .m_axi_arid        (arid),
    .m_axi_araddr      (araddr),
    .m_axi_arlen       (arlen),
    .m_axi_arsize      (arsize),
    .m_axi_arburst     (arburst),
    .m_axi_arprot      (arprot),
    .m_axi_rvalid      (rvalid),
    .m_axi_rready      (rready),
    .m_axi_rid         (rid),
    .m_axi_rdata       (rdata),
    .m_axi_rresp       (rresp),
    .m_axi_rlast       (1'b1),
    .m_axi_arlock      (arlock),
    .m_axi_awvalid     (awvalid),
    .m_axi_awready     (1'b1),
    .m_axi_wvalid      (wvalid),
    .m_axi_wready      (1'b1),
    .m_axi_bvalid      (1'b0),
    .m_axi_bid         (3'd0),
    .m_axi_bresp       (2'b00),
    .flush_fence_valid (fence_valid),
    .flush_fence       (fence),
    .flush_domain_valid(dflush_valid),
    .flush_domains     (dflush),
    .walk_hold         (walk_hold),
    .stat_walk         (stat_walk),
    .stat_walk_domain  (stat_walk_domain),
    .stat_pte          (stat_pte),
    .stat_pte_domain   (stat_pte_domain)
  );

  string test_name;

  function automatic void fail(string what);
    errors++;
    $error("directed case %0d (NWALKERS=%0d PWC_ENTRIES=%0d NDOMAINS=%0d) %s: %s", CASE_ID, NWALKERS,
           PWC_ENTRIES, NDOMAINS, test_name, what);
  endfunction

  function automatic string res_text(res_t r);
    return $sformatf("st=%0d ppn=%011h size=%0d s1size=%0d s1perm=%07b gperm=%06b gpage=%010h impl=%0d s1v=%0d abit=%0d",
                     r.status, r.ppn, r.size, r.s1size, r.s1perm, r.gperm, r.gpage, r.implicit, r.s1valid, r.abit);
  endfunction

  function automatic string reads_text(addr_q q);
    string s = "";
    foreach (q[k]) s = {s, $sformatf(" %014h", q[k])};
    return s;
  endfunction

  // ---------------------------------------------------------------------
  // memory and bus errors, by 8-byte word
  logic [63:0] mem[longint unsigned];
  bit          bad[longint unsigned];
  logic [43:0] next_page;
  logic [43:0] next_gpage;
  // system page of a guest page, by g-stage root and guest page
  logic [43:0] g2s[logic [87:0]];
  // first-stage tables mapped by NAPOT g leaves
  bit          napot_tables;
  int          napot_count;

  function automatic logic [63:0] rd(logic [55:0] a);
    return mem.exists(a >> 3) ? mem[a>>3] : 64'h0;
  endfunction

  function automatic logic [63:0] pte(logic [43:0] ppn, logic [7:0] flags);
    return {10'b0, ppn, 2'b0, flags};
  endfunction

  function automatic logic [43:0] alloc(int pages);
    logic [43:0] p = next_page;
    next_page += 44'(pages);
    return p;
  endfunction

  // index of a level, the top one 11 bits wide for a g stage
  // levels of a mode; a kind-G walk under a bare g mode walks as Sv39x4
  function automatic int levels_of(int mode);
    return mode <= 1 ? 3 : mode + 2;
  endfunction

  function automatic longint unsigned index_of(logic [58:0] page, int level, bit top, bit gstage);
    longint unsigned mask = (top && gstage) ? 64'h7ff : 64'h1ff;
    return (page >> (9 * level)) & mask;
  endfunction

  // g-stage map of one guest page to a system page, leaf at the given level
  function automatic void g_map(ctx_t c, logic [43:0] gpage, logic [43:0] spage, int level, logic [7:0] flags);
    g_map_pte(c, gpage, level, pte(spage, flags));
  endfunction

  // the same with a whole leaf pte
  function automatic void g_map_pte(ctx_t c, logic [43:0] gpage, int level, logic [63:0] leaf);
    int levels = levels_of(c.gmode);
    logic [55:0] tbl = {c.groot[43:2], 2'b00, 12'h000};
    logic [55:0] slot;
    logic [63:0] e;
    for (int l = levels - 1; l > level; l--) begin
      slot = tbl + 56'(index_of(gpage, l, l == levels - 1, 1) * 8);
      e = rd(slot);
      if (!e[V]) begin
        e = pte(alloc(1), F_PTR);
        mem[slot>>3] = e;
      end
      tbl = {e[53:10], 12'h000};
    end
    slot = tbl + 56'(index_of(gpage, level, level == levels - 1, 1) * 8);
    mem[slot>>3] = leaf;
  endfunction

  // sixteen fresh pages, aligned for a NAPOT leaf
  function automatic logic [43:0] alloc16();
    logic [43:0] p = (next_page + 44'hf) & ~44'hf;
    next_page = p + 44'd16;
    return p;
  endfunction

  // a NAPOT leaf over the 64 KiB range of base
  function automatic logic [63:0] napot_pte(logic [43:0] base, logic [7:0] flags);
    logic [63:0] e = pte((base & ~44'hf) | 44'h8, flags);
    e[N] = 1;
    return e;
  endfunction

  // a NAPOT g leaf in every slot of the 64 KiB range of a guest page
  function automatic void g_map_napot(ctx_t c, logic [43:0] gpage, logic [43:0] sbase, logic [7:0] flags);
    for (int k = 0; k < 16; k++) g_map_pte(c, (gpage & ~44'hf) | 44'(k), 0, napot_pte(sbase, flags));
  endfunction

  // address of the g-stage leaf slot of a guest page (4 KiB g leaves)
  function automatic logic [55:0] g_leaf_slot(ctx_t c, logic [43:0] gpage);
    int levels = levels_of(c.gmode);
    logic [55:0] tbl = {c.groot[43:2], 2'b00, 12'h000};
    logic [63:0] e;
    for (int l = levels - 1; l > 0; l--) begin
      e = rd(tbl + 56'(index_of(gpage, l, l == levels - 1, 1) * 8));
      tbl = {e[53:10], 12'h000};
    end
    return tbl + 56'(index_of(gpage, 0, levels == 1, 1) * 8);
  endfunction

  // a fresh first-stage table page: system page for kind S and a bare g stage,
  // else a guest page in one 2 MiB region, mapped by a 4 KiB g leaf
  function automatic logic [43:0] new_table(ctx_t c);
    logic [43:0] gp;
    logic [43:0] sb;
    if (c.kind == KIND_S || c.gmode == 0) return alloc(1);
    if (napot_tables) begin
      // a table page inside a 64 KiB range that one NAPOT g leaf maps
      gp = ((next_gpage + 44'hf) & ~44'hf) | 44'(5 + napot_count++ % 9);
      next_gpage = (gp & ~44'hf) + 44'd16;
      sb = alloc16();
      g_map_napot(c, gp, sb, F_GDATA);
      g2s[{c.groot, gp}] = sb | (gp & 44'hf);
      return gp;
    end
    gp = next_gpage;
    next_gpage += 1;
    g2s[{c.groot, gp}] = alloc(1);
    g_map(c, gp, g2s[{c.groot, gp}], 0, F_GDATA);
    return gp;
  endfunction

  function automatic logic [55:0] s1_sys(ctx_t c, logic [55:0] a);
    if (c.kind == KIND_S || c.gmode == 0) return a;
    return {g2s[{c.groot, a[55:12]}], a[11:0]};
  endfunction

  // guest page of the first-stage table that holds the pte of a level
  function automatic logic [43:0] s1_table(ctx_t c, logic [46:0] vpn, int level);
    int levels = levels_of(c.s1mode);
    logic [55:0] tbl = {c.s1root, 12'h000};
    for (int l = levels - 1; l > level; l--) tbl = {rd(s1_sys(c, tbl + 56'(vpn[9*l+:9]) * 8)) >> 10, 12'h000};
    return tbl[55:12];
  endfunction

  // leaf page of a 4 KiB first-stage mapping
  function automatic logic [43:0] s1_leaf(ctx_t c, logic [46:0] vpn);
    logic [63:0] e = rd(s1_sys(c, {s1_table(c, vpn, 0), 12'h000} + 56'(vpn[8:0]) * 8));
    return e[53:10];
  endfunction

  // first-stage map of a vpn, leaf at the given level; returns the leaf slot (guest address)
  function automatic logic [55:0] s1_map(ctx_t c, logic [46:0] vpn, int level, logic [63:0] leaf);
    int levels = levels_of(c.s1mode);
    logic [55:0] tbl = {c.s1root, 12'h000};
    logic [55:0] slot;
    logic [63:0] e;
    for (int l = levels - 1; l > level; l--) begin
      slot = tbl + 56'(vpn[9*l+:9]) * 8;
      e = rd(s1_sys(c, slot));
      if (!e[V]) begin
        e = pte(new_table(c), F_PTR);
        mem[s1_sys(c, slot)>>3] = e;
      end
      tbl = {e[53:10], 12'h000};
    end
    slot = tbl + 56'(vpn[9*level+:9]) * 8;
    mem[s1_sys(c, slot)>>3] = leaf;
    return slot;
  endfunction

  // a data page of kind VS: a guest page in the table region, mapped to a fresh system page
  function automatic logic [43:0] guest_data(ctx_t c, logic [7:0] gflags);
    logic [43:0] gp = next_gpage;
    next_gpage += 1;
    g2s[{c.groot, gp}] = alloc(1);
    g_map(c, gp, g2s[{c.groot, gp}], 0, gflags);
    return gp;
  endfunction

  // ---------------------------------------------------------------------
  // reference walk; reads are listed in order
  addr_q m_reads;
  longint unsigned m_err[$];

  function automatic bit m_read(logic [55:0] a, output logic [63:0] data);
    m_reads.push_back(a);
    data = rd(a);
    return !bad.exists(a >> 3);
  endfunction

  function automatic bit malformed(logic [63:0] e);
    return !e[V] || (e[W] && !e[R]) || e[60:54] != 0 || e[62:61] != 0;
  endfunction

  // Svnapot: N only on a level-0 leaf with ppn[3:0] = 1000, which maps 64 KiB
  function automatic bit napot_reserved(logic [63:0] e, int level);
    return e[N] && (!(e[R] || e[X]) || level != 0 || e[13:10] != 4'b1000);
  endfunction

  // leaf size, and the page-number bits taken from the page translated
  function automatic int leaf_size(logic [63:0] e, int level);
    if (e[N]) return SZ_64K;
    return level == 0 ? SZ_4K : level + 1;
  endfunction

  function automatic logic [43:0] leaf_mask(logic [63:0] e, int level);
    if (e[N]) return 44'hf;
    return (44'(1) << (9 * level)) - 1;
  endfunction

  // g stage of one gpa, as a U-mode access; implicit: a first-stage pte read. A final leaf
  // with A clear is returned as it is; an implicit read that passes but for A faults with
  // the a-bit flag.
  function automatic int m_g(ctx_t c, bit gmxr, logic [58:0] gpa, bit implicit, output logic [55:0] spa,
                             output int size, output logic [63:0] leaf, output bit abit);
    int levels = levels_of(c.gmode);
    int width = 14 + 9 * levels_of(c.gmode);
    logic [55:0] tbl;
    logic [63:0] e;
    logic [43:0] mask;
    spa = gpa;
    size = SZ_BARE;
    leaf = '0;
    abit = 0;
    if (c.gmode == 0) return ST_OK;
    if ((gpa >> width) != 0) return ST_GPF;
    tbl = {c.groot[43:2], 2'b00, 12'h000};
    for (int l = levels - 1; l >= 0; l--) begin
      if (!m_read(tbl + 56'(index_of(59'(gpa[58:12]), l, l == levels - 1, 1) * 8), e)) return ST_AF;
      if (malformed(e) || napot_reserved(e, l)) return ST_GPF;
      if (!e[R] && !e[X]) begin
        if (e[A] || e[D] || e[U] || l == 0) return ST_GPF;
        tbl = {e[53:10], 12'h000};
        continue;
      end
      mask = (44'(1) << (9 * l)) - 1;
      if ((e[53:10] & mask) != 0 || !e[U]) return ST_GPF;
      if (implicit && !(e[R] || (e[X] && gmxr))) return ST_GPF;
      if (implicit && !e[A]) begin
        abit = 1;
        return ST_GPF;
      end
      mask = leaf_mask(e, l);
      spa = {(e[53:10] & ~mask) | (44'(gpa[58:12]) & mask), gpa[11:0]};
      size = leaf_size(e, l);
      leaf = e;
      return ST_OK;
    end
    return ST_GPF;
  endfunction

  function automatic res_t m_walk(ctx_t c, logic [46:0] vpn, bit gmxr);
    res_t r = '0;
    int levels = levels_of(c.s1mode);
    logic [55:0] tbl;
    logic [55:0] slot;
    logic [55:0] spa;
    logic [63:0] e;
    logic [63:0] gleaf;
    logic [43:0] mask;
    logic [43:0] page;
    int gsize;
    int s1size;
    int st;
    bit abit;
    bit global_path = 0;
    m_reads.delete();
    if (c.kind == KIND_G) begin
      st = m_g(c, gmxr, {vpn, 12'h000}, 0, spa, gsize, gleaf, abit);
      r.status = 2'(st);
      // the walk knows no access offset; the l1 adds its own to a final fault
      if (st == ST_GPF) r.gpage = vpn;
      if (st == ST_OK) begin
        r.ppn = spa[55:12];
        r.size = 3'(gsize);
        r.s1size = 3'(gsize);
        r.gperm = {gleaf[D], gleaf[A], gleaf[U], gleaf[X], gleaf[W], gleaf[R]};
        r.gpage = vpn;
      end
      return r;
    end
    tbl = {c.s1root, 12'h000};
    for (int l = levels - 1; l >= 0; l--) begin
      slot = tbl + 56'(vpn[9*l+:9]) * 8;
      if (c.kind == KIND_VS) begin
        st = m_g(c, gmxr, slot, 1, spa, gsize, gleaf, abit);
        if (st != ST_OK) begin
          r.status = 2'(st);
          if (st == ST_GPF) begin
            // the gpa of an implicit fault is the address of the pte
            r.gpage = 47'(slot[55:12]);
            r.ppn = 44'(slot[11:0]);
            r.implicit = 1;
            r.abit = abit;
          end
          return r;
        end
        slot = spa;
      end
      if (!m_read(slot, e)) begin
        r.status = ST_AF;
        return r;
      end
      if (malformed(e) || napot_reserved(e, l)) begin
        r.status = ST_PF;
        return r;
      end
      if (!e[R] && !e[X]) begin
        if (e[A] || e[D] || e[U] || l == 0) begin
          r.status = ST_PF;
          return r;
        end
        global_path |= e[G];
        tbl = {e[53:10], 12'h000};
        continue;
      end
      mask = (44'(1) << (9 * l)) - 1;
      if ((e[53:10] & mask) != 0) begin
        r.status = ST_PF;
        return r;
      end
      mask = leaf_mask(e, l);
      page = (e[53:10] & ~mask) | (44'(vpn) & mask);
      s1size = leaf_size(e, l);
      r.s1perm = {e[D], e[A], e[G] | global_path, e[U], e[X], e[W], e[R]};
      r.s1size = 3'(s1size);
      r.s1valid = 1;
      if (c.kind == KIND_S) begin
        r.ppn = page;
        r.size = 3'(s1size);
        return r;
      end
      if (!e[A] && c.gmode != 0) begin
        // a VS leaf with A clear ends the walk; the final gpa is not translated
        r.ppn = page;
        r.size = 3'(s1size);
        r.gpage = 47'(page);
        return r;
      end
      st = m_g(c, gmxr, {page, 12'h000}, 0, spa, gsize, gleaf, abit);
      r.status = 2'(st);
      if (st == ST_GPF) r.gpage = 47'(page);
      if (st == ST_OK) begin
        r.ppn = spa[55:12];
        // the smaller leaf; a NAPOT first-stage leaf of an effective 4 KiB page stands for that page
        r.size = 3'(gsize < s1size ? gsize : s1size);
        if (e[N] && r.size == SZ_4K) r.s1size = SZ_4K;
        // a bare g stage grants every permission
        r.gperm = c.gmode == 0 ? 6'b111111 : {gleaf[D], gleaf[A], gleaf[U], gleaf[X], gleaf[W], gleaf[R]};
        r.gpage = 47'(page);
      end
      return r;
    end
    r.status = ST_PF;
    return r;
  endfunction

  // reads of a constant-time walk: 3 or 4 for one stage, s1 * (g + 1) + g for two
  function automatic int full_count(ctx_t c);
    int s1 = levels_of(c.s1mode);
    int g = levels_of(c.gmode);
    if (c.kind == KIND_G) return g;
    if (c.kind == KIND_S || c.gmode == 0) return s1;
    return s1 * (g + 1) + g;
  endfunction

  // ---------------------------------------------------------------------
  // axi slave with a fixed latency, and the read log of each walker
  typedef struct {
    int          id;
    logic [55:0] addr;
    longint      due;
  } pend_t;

  pend_t  pend[$];
  addr_q  seen[NW];
  longint cycle;
  int     latency;

  // event bookkeeping: expected stat pulses and the walker domains
  int     cur_dom[NW];
  logic [NW-1:0] exp_walk;
  logic [NW*`GCR_DOM_W-1:0] exp_walk_dom;
  logic   exp_pte;
  logic [`GCR_DOM_W-1:0] exp_pte_dom;
  int     pte_events;

  always @(posedge clk) begin
    if (start && !done) begin
      cycle++;
      exp_walk = '0;
      exp_pte = 0;
      for (int i = 0; i < NW; i++) begin
        if (!rst && s_walk_valid[i] && s_walk_ready[i]) begin
          logic [`GCR_WREQ_W-1:0] q = s_walk_req[i*`GCR_WREQ_W+:`GCR_WREQ_W];
          cur_dom[i] = int'(q[`GCR_CTX_DOM]);
          exp_walk[i] = 1;
          exp_walk_dom[i*`GCR_DOM_W+:`GCR_DOM_W] = 4'(cur_dom[i]);
        end
      end
      if (!rst && arvalid && arready) begin
        pend_t p;
        if (arlen != 0 || arsize != 3 || arburst != 1 || arprot != 3'b001) fail("ar attributes");
        if (arid >= NW) fail($sformatf("arid %0d", arid));
        p.id = arid;
        p.addr = araddr;
        p.due = cycle + latency;
        pend.push_back(p);
        seen[arid].push_back(araddr);
        exp_pte = 1;
        exp_pte_dom = 4'(cur_dom[arid]);
        pte_events++;
      end
      // events of this cycle, pulsed with their handshakes
      if (!rst) begin
        for (int i = 0; i < NW; i++) begin
          if (stat_walk[i] !== exp_walk[i] ||
              (exp_walk[i] && stat_walk_domain[i*`GCR_DOM_W+:`GCR_DOM_W] !== exp_walk_dom[i*`GCR_DOM_W+:`GCR_DOM_W]))
            fail($sformatf("walker %0d: stat_walk %0b domain %0d, expected %0b domain %0d", i, stat_walk[i],
                           stat_walk_domain[i*`GCR_DOM_W+:`GCR_DOM_W], exp_walk[i],
                           exp_walk_dom[i*`GCR_DOM_W+:`GCR_DOM_W]));
        end
        if (stat_pte !== exp_pte || (exp_pte && stat_pte_domain !== exp_pte_dom))
          fail($sformatf("stat_pte %0b domain %0d, expected %0b domain %0d", stat_pte, stat_pte_domain, exp_pte,
                         exp_pte_dom));
      end
      rvalid <= 0;
      if (!rst && pend.size() > 0 && pend[0].due <= cycle) begin
        rvalid <= 1;
        rid <= 3'(pend[0].id);
        rdata <= rd(pend[0].addr);
        rresp <= bad.exists(pend[0].addr >> 3) ? 2'b10 : 2'b00;
        void'(pend.pop_front());
      end
      if (!rst && !rready) fail("rready low out of reset");
      // walks here are ordinary: no exclusive read and no write
      if (!rst && arvalid && arlock) fail("exclusive read from an ordinary walk");
      if (!rst && (awvalid || wvalid)) fail("write from an ordinary walk");
    end
  end

  // ---------------------------------------------------------------------
  // drivers
  function automatic logic [`GCR_WREQ_W-1:0] pack(ctx_t c, logic [46:0] vpn, bit gmxr, bit ct);
    logic [`GCR_WREQ_W-1:0] q = '0;
    logic [3:0] mode_code[4] = '{`GCR_MODE_BARE, `GCR_MODE_SV39, `GCR_MODE_SV48, `GCR_MODE_SV57};
    q[`GCR_CTX_VPN] = vpn;
    q[`GCR_CTX_KIND] = 2'(c.kind);
    q[`GCR_CTX_ASID] = c.asid;
    q[`GCR_CTX_VMID] = c.vmid;
    q[`GCR_CTX_DOM] = 4'(c.dom);
    q[`GCR_CTX_GMXR] = gmxr;
    q[`GCR_CTX_S1MODE] = mode_code[c.s1mode];
    q[`GCR_CTX_S1PPN] = c.s1root;
    q[`GCR_CTX_GMODE] = mode_code[c.gmode];
    q[`GCR_CTX_GPPN] = c.groot;
    q[`GCR_WREQ_CT] = ct;
    q[`GCR_WREQ_BANK] = 2'(CASE_ID);
    q[`GCR_WREQ_ENTRY] = 3'(vpn);
    return q;
  endfunction

  task automatic reset_dut();
    @(posedge clk);
    rst <= 1;
    s_walk_valid <= '0;
    fence_valid <= 0;
    dflush_valid <= 0;
    m_wres_ready <= '1;
    repeat (3) @(posedge clk);
    pend.delete();
    foreach (seen[i]) seen[i].delete();
    rst <= 0;
    @(posedge clk);
  endtask

  // fresh memory for a test
  task automatic new_test(string name);
    test_name = name;
    reset_dut();
    mem.delete();
    bad.delete();
    g2s.delete();
    next_page = 44'h80000;
    next_gpage = 44'h23400;
    napot_tables = 0;
  endtask

  task automatic send(int w, ctx_t c, logic [46:0] vpn, bit gmxr, bit ct);
    seen[w].delete();
    s_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W] <= pack(c, vpn, gmxr, ct);
    s_walk_valid[w] <= 1;
    do @(posedge clk); while (!s_walk_ready[w]);
    s_walk_valid[w] <= 0;
  endtask

  task automatic receive(int w, output res_t r);
    int waited = 0;
    while (!m_wres_valid[w] || !m_wres_ready[w]) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail($sformatf("walker %0d gave no result", w));
        r = '0;
        return;
      end
    end
    r = m_wres[w*`GCR_WRES_W+:`GCR_WRES_W];
    @(posedge clk);
  endtask

  task automatic walk(int w, ctx_t c, logic [46:0] vpn, bit gmxr, bit ct, output res_t r, output addr_q reads);
    send(w, c, vpn, gmxr, ct);
    receive(w, r);
    reads = seen[w];
  endtask

  // a walk checked against the reference; exact: the reads are the full path
  // (after reset, and only where no g-stage walk-cache hit can shorten one
  // walk), ct: the full path padded with its last address
  task automatic check_walk(int w, ctx_t c, logic [46:0] vpn, bit gmxr, bit ct, bit exact, string what,
                            output res_t got);
    res_t expected;
    addr_q reads;
    addr_q plan;
    int n;
    walk(w, c, vpn, gmxr, ct, got, reads);
    expected = m_walk(c, vpn, gmxr);
    plan = m_reads;
    if (got !== expected)
      fail($sformatf("%s vpn %010h\n  got      %s\n  expected %s", what, vpn, res_text(got), res_text(expected)));
    if (ct) begin
      n = full_count(c);
      if (reads.size() != n) fail($sformatf("%s: constant-time walk read %0d times, expected %0d\n  reads%s\n  path %s",
                                            what, reads.size(), n, reads_text(reads), reads_text(plan)));
      for (int k = 0; k < reads.size() && k < n; k++) begin
        if (plan.size() > 0 && reads[k] !== plan[k < plan.size() ? k : plan.size() - 1])
          fail($sformatf("%s: constant-time read %0d at %014h\n  reads%s\n  path %s", what, k, reads[k],
                         reads_text(reads), reads_text(plan)));
        if (plan.size() == 0 && reads[k] !== reads[0])
          fail($sformatf("%s: padding reads differ%s", what, reads_text(reads)));
      end
    end else if (exact && (c.kind != KIND_VS || c.gmode == 0) ? reads != plan : !subsequence(reads, plan)) begin
      fail($sformatf("%s: reads%s\n  expected%s", what, reads_text(reads), reads_text(plan)));
    end
  endtask

  // every read lies on the walk path, in order; a walk-cache hit skips reads
  function automatic bit subsequence(addr_q a, addr_q b);
    int j = 0;
    foreach (a[i]) begin
      while (j < b.size() && b[j] !== a[i]) j++;
      if (j == b.size()) return 0;
      j++;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------
  // contexts
  function automatic ctx_t make_ctx(int kind, int dom, int s1mode, int gmode, logic [13:0] vmid);
    ctx_t c;
    c.kind = kind;
    c.dom = dom % NDOMAINS;
    c.asid = 16'h0100 + 16'(dom);
    c.vmid = vmid;
    c.s1mode = s1mode;
    c.gmode = gmode;
    c.groot = (alloc(8) + 44'd3) & ~44'd3;
    c.s1root = '0;
    return c;
  endfunction

  function automatic ctx_t make_space(int kind, int dom, int s1mode, int gmode, logic [13:0] vmid);
    ctx_t c = make_ctx(kind, dom, s1mode, gmode, vmid);
    if (kind != KIND_G) c.s1root = new_table(c);
    return c;
  endfunction

  // a vpn whose indices are small and distinct, in the lower half
  function automatic logic [46:0] vpn_of(ctx_t c, int i3, int i2, int i1, int i0);
    logic [46:0] v = {2'b0, 9'(i3), 9'(i2), 9'(i1), 9'(i0)};
    if (c.kind == KIND_G) return c.gmode == 2 ? v : {9'b0, v[28:0]};
    if (c.s1mode == 1) return {11'b0, v[26:0]};
    return v;
  endfunction

  // map a vpn with a leaf at the given level; for kind G a g leaf
  function automatic void map_page(ctx_t c, logic [46:0] vpn, int level, logic [7:0] gflags);
    logic [43:0] mask = (44'(1) << (9 * level)) - 1;
    if (c.kind == KIND_G) begin
      g_map(c, 44'(vpn) & ~mask, (alloc(1 << (9 * level)) + mask) & ~mask, level, gflags);
    end else if (c.kind == KIND_S || c.gmode == 0) begin
      void'(s1_map(c, vpn, level, pte((alloc(1 << (9 * level)) + mask) & ~mask, F_DATA)));
    end else begin
      // guest leaf at any level over a guest page mapped by a 4 KiB g leaf
      logic [43:0] gp = guest_data(c, gflags);
      void'(s1_map(c, vpn, level, pte(gp & ~mask, F_DATA)));
      if (level > 0) g_map(c, (gp & ~mask) | (44'(vpn) & mask), alloc(1), 0, gflags);
    end
  endfunction

  // ---------------------------------------------------------------------
  // tests
  res_t r;

  // 1: v=1 with a bare g stage translates, every gpa passed through
  task automatic t_bare();
    ctx_t c;
    logic [46:0] vpn;
    for (int s1mode = 1; s1mode <= 2; s1mode++) begin
      for (int level = 0; level < levels_of(s1mode); level++) begin
        for (int ct = 0; ct < 2; ct++) begin
          new_test($sformatf("bare g stage, s1mode %0d, leaf level %0d, ct %0d", s1mode, level, ct));
          c = make_space(KIND_VS, 3, s1mode, 0, 14'h0022);
          vpn = vpn_of(c, 1, 2, 3, 4);
          map_page(c, vpn, level, F_GDATA);
          check_walk(0, c, vpn, 0, ct, 1, "first walk", r);
          if (r.status != ST_OK) fail("a bare g stage did not translate");
          // again, from the walk cache, and on another walker
          check_walk(NW - 1, c, vpn, 1, ct, 0, "second walk", r);
          // a first-stage fault under a bare g stage
          vpn = vpn_of(c, 2, 5, 3, 9);
          void'(s1_map(c, vpn, 0, pte(alloc(1), 8'h41)));
          check_walk(0, c, vpn, 0, ct, 0, "first-stage fault", r);
          if (r.status != ST_PF) fail("a first-stage fault under a bare g stage was not a page fault");
        end
      end
    end
  endtask

  // 2: guest-page fault offsets and the final bus error
  task automatic t_gpf();
    ctx_t c;
    logic [46:0] vpn;
    logic [43:0] gp;
    for (int gmode = 1; gmode <= 2; gmode++) begin
      // implicit fault at each first-stage level: the table page read is denied
      for (int level = 0; level < 3; level++) begin
        new_test($sformatf("implicit fault at level %0d, gmode %0d", level, gmode));
        c = make_space(KIND_VS, 5, 1, gmode, 14'h0005);
        vpn = vpn_of(c, 0, 7 + level, 300 + level, 511 - level);
        map_page(c, vpn, 0, F_GDATA);
        // the table page holding the pte of this level becomes execute-only in the g stage
        gp = s1_table(c, vpn, level);
        mem[g_leaf_slot(c, gp)>>3] = pte(g2s[{c.groot, gp}], F_GXONLY);
        check_walk(0, c, vpn, 0, 0, 1, "implicit fault", r);
        if (r.status != ST_GPF || !r.implicit || r.ppn[11:0] != 12'(vpn[9*level+:9] * 8))
          fail($sformatf("implicit fault offset %03h, expected %03h", r.ppn[11:0], vpn[9*level+:9] * 8));
        // gmxr lets the read through
        check_walk(NW - 1, c, vpn, 1, 0, 0, "implicit read with gmxr", r);
        if (r.status != ST_OK) fail("gmxr did not allow the implicit read");
        // constant time, every level
        check_walk(0, c, vpn, 0, 1, 0, "implicit fault, constant time", r);
      end
      // final g-stage fault: first-stage bits and the page, no offset
      new_test($sformatf("final fault, gmode %0d", gmode));
      c = make_space(KIND_VS, 6, 2, gmode, 14'h0006);
      vpn = vpn_of(c, 3, 4, 5, 6);
      map_page(c, vpn, 0, 8'hcf);  // u clear
      check_walk(0, c, vpn, 0, 0, 1, "final fault", r);
      if (r.status != ST_GPF || !r.s1valid || r.implicit || r.ppn != 0) fail("final fault fields");
      // final bus error: first-stage bits with s1valid
      vpn = vpn_of(c, 3, 4, 5, 7);
      map_page(c, vpn, 0, F_GDATA);
      bad[g_leaf_slot(c, s1_leaf(c, vpn))>>3] = 1;
      check_walk(0, c, vpn, 0, 0, 0, "final bus error", r);
      if (r.status != ST_AF || !r.s1valid) fail("final bus error fields");
      check_walk(0, c, vpn, 0, 1, 0, "final bus error, constant time", r);
      // implicit bus error on the leaf table page: no first-stage bits
      vpn = vpn_of(c, 3, 9, 5, 8);
      map_page(c, vpn, 0, F_GDATA);
      bad[g_leaf_slot(c, s1_table(c, vpn, 0))>>3] = 1;
      check_walk(0, c, vpn, 0, 0, 0, "implicit bus error", r);
      if (r.status != ST_AF || r.s1valid) fail("implicit bus error fields");
      // kind G fault: the page, no offset
      c = make_ctx(KIND_G, 7, 0, gmode, 14'h0007);
      vpn = vpn_of(c, 1, 1, 1, 1);
      map_page(c, vpn, 0, 8'hcf);
      check_walk(0, c, vpn, 0, 0, 0, "kind G fault", r);
      if (r.status != ST_GPF || r.ppn != 0 || r.gpage != vpn) fail("kind G fault fields");
    end
  endtask

  // 3: a fence at every cycle of a walk that inserts from a stale pointer, and
  // a domain flush at every cycle of a walk (the walk-cache checker sees the flush)
  task automatic t_fence_sweep();
    ctx_t c;
    logic [46:0] va;
    logic [46:0] vb;
    logic [55:0] root_slot;
    logic [63:0] new_root;
    res_t old_b;
    res_t r1;
    res_t r2;
    addr_q reads;
    logic [`GCR_FENCE_W-1:0] f;
    for (int kind = 0; kind < 3; kind++) begin
      for (int flush = 0; flush < 2; flush++) begin
        for (int k = 0; k < 40; k++) begin
          new_test($sformatf("fence sweep, kind %0d, %s at %0d", kind, flush ? "domain flush" : "fence", k));
          latency = 2;
          c = kind == KIND_G ? make_ctx(KIND_G, 1, 0, 1, 14'h0011) : make_space(kind, 1, 1, 1, 14'h0011);
          va = vpn_of(c, 0, 1, 2, 3);
          vb = vpn_of(c, 0, 1, 9, 3);
          map_page(c, va, 0, F_GDATA);
          map_page(c, vb, 0, F_GDATA);
          // warm the walk cache with the root pointer
          check_walk(0, c, va, 0, 0, 1, "warm walk", r1);
          old_b = m_walk(c, vb, 0);
          // A new table under the root slot, with a new leaf for vb. A domain
          // flush is no fence, so its walks see no table change.
          if (flush) begin
          end else if (kind == KIND_G) begin
            root_slot = {c.groot[43:2], 2'b00, 12'h000} + 56'(index_of(44'(vb), 2, 1, 1) * 8);
            new_root = pte(alloc(1), F_PTR);
            mem[root_slot>>3] = new_root;
            map_page(c, vb, 0, F_GDATA);
          end else begin
            root_slot = s1_sys(c, {c.s1root, 12'h000} + 56'(vb[26:18]) * 8);
            new_root = pte(new_table(c), F_PTR);
            mem[root_slot>>3] = new_root;
            map_page(c, vb, 0, F_GDATA);
          end
          f = '0;
          f[`GCR_FENCE_TYPE] = kind == KIND_S ? `GCR_FENCE_SFENCE : (kind == KIND_VS ? `GCR_FENCE_VVMA : `GCR_FENCE_GVMA);
          f[`GCR_FENCE_VMV] = 1;
          f[`GCR_FENCE_VMID] = c.vmid;
          f[`GCR_FENCE_DOM] = 4'(c.dom);
          fork
            begin
              walk(0, c, vb, 0, 0, r1, reads);
            end
            begin
              repeat (k + 1) @(posedge clk);
              if (flush) begin
                dflush_valid <= 1;
                dflush <= NDOMAINS'(1) << c.dom;
              end else begin
                fence_valid <= 1;
                fence <= f;
              end
              @(posedge clk);
              fence_valid <= 0;
              dflush_valid <= 0;
            end
          join
          if (r1 !== old_b && r1 !== m_walk(c, vb, 0))
            fail($sformatf("walk across the fence\n  got %s\n  old %s\n  new %s", res_text(r1), res_text(old_b),
                           res_text(m_walk(c, vb, 0))));
          repeat (4) @(posedge clk);
          // nothing read through the old root pointer serves a walk after the fence
          check_walk(NW - 1, c, vb, 0, 0, 0, "walk after the fence", r2);
        end
      end
    end
    latency = 3;
  endtask

  // 4: walk hold after two restarts, and the event outputs
  task automatic wait_hold(bit value, int limit, string what);
    for (int n = 0; n <= limit; n++) begin
      if (walk_hold === value) return;
      @(posedge clk);
    end
    fail($sformatf("walk_hold not %0b within %0d cycles: %s", value, limit, what));
  endtask

  task automatic expect_hold(bit value, int cycles, string what);
    repeat (cycles) begin
      @(posedge clk);
      if (walk_hold !== value) begin
        fail($sformatf("walk_hold %0b, expected %0b: %s", walk_hold, value, what));
        return;
      end
    end
  endtask

  task automatic pulse_fence(logic [`GCR_FENCE_W-1:0] f);
    fence_valid <= 1;
    fence <= f;
    @(posedge clk);
    fence_valid <= 0;
  endtask

  task automatic t_hold();
    ctx_t c;
    logic [46:0] vpn;
    logic [`GCR_FENCE_W-1:0] f;
    logic [`GCR_FENCE_W-1:0] other;
    int start_events;
    new_test("walk hold");
    latency = 30;
    c = make_space(KIND_S, 2, 1, 0, 14'h0);
    vpn = vpn_of(c, 0, 5, 6, 7);
    map_page(c, vpn, 0, F_GDATA);
    f = '0;
    f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;
    other = f;
    other[`GCR_FENCE_ASV] = 1;
    other[`GCR_FENCE_ASID] = c.asid + 16'd1;
    start_events = pte_events;
    m_wres_ready[0] <= 0;
    send(0, c, vpn, 0, 0);
    repeat (10) @(posedge clk);
    pulse_fence(other);
    expect_hold(0, 50, "a fence of another asid restarts nothing");
    pulse_fence(f);
    // a second fence before the restart takes place adds none
    repeat (2) @(posedge clk);
    pulse_fence(f);
    expect_hold(0, 80, "one restart");
    pulse_fence(f);
    wait_hold(1, 2, "second restart");
    expect_hold(1, 200, "held until the walk is answered");
    if (!m_wres_valid[0]) fail("walk did not finish");
    m_wres_ready[0] <= 1;
    receive(0, r);
    if (r !== m_walk(c, vpn, 0)) fail("restarted walk result");
    wait_hold(0, 2, "walk answered");
    if (pte_events - start_events < 3) fail("too few reads counted");
    // a new walk starts with no restarts
    send(0, c, vpn, 0, 0);
    repeat (5) @(posedge clk);
    pulse_fence(f);
    expect_hold(0, 100, "one restart of a new walk");
    receive(0, r);
    expect_hold(0, 5, "idle");
    // a fence while idle counts for nobody
    pulse_fence(f);
    send(0, c, vpn, 0, 0);
    repeat (3) @(posedge clk);
    pulse_fence(f);
    expect_hold(0, 80, "fence before the walk, then one restart");
    receive(0, r);
    latency = 3;
  endtask

  // 5: constant-time read count for every mode and walk-cache hit pattern
  task automatic t_ct();
    ctx_t c;
    logic [46:0] vpn;
    logic [46:0] near;
    int levels;
    for (int kind = 0; kind < 3; kind++) begin
      for (int s1mode = 1; s1mode <= 3; s1mode++) begin
        for (int gmode = kind == KIND_VS ? 0 : 1; gmode <= 3; gmode++) begin
          if (kind == KIND_S && gmode > 1) continue;
          if (kind == KIND_G && s1mode > 1) continue;
          levels = kind == KIND_G ? levels_of(gmode) : levels_of(s1mode);
          for (int leaf = 0; leaf < levels; leaf++) begin
            new_test($sformatf("constant time, kind %0d, modes %0d/%0d, leaf level %0d", kind, s1mode, gmode, leaf));
            c = kind == KIND_G ? make_ctx(KIND_G, 4, 0, gmode, 14'h0044) : make_space(kind, 4, s1mode, gmode, 14'h0044);
            vpn = vpn_of(c, 1, 3, 5, 7);
            near = vpn_of(c, 1, 3, 5, 8);
            map_page(c, vpn, leaf, F_GDATA);
            if (leaf == 0) map_page(c, near, 0, F_GDATA);
            // cold, then with the walk cache warm from the same and a neighbouring page
            check_walk(0, c, vpn, 0, 1, 0, "cold", r);
            check_walk(0, c, vpn, 0, 0, 0, "warm-up", r);
            check_walk(NW - 1, c, vpn, 0, 1, 0, "warm", r);
            if (leaf == 0) begin
              check_walk(0, c, near, 0, 0, 0, "neighbour", r);
              check_walk(0, c, vpn, 0, 1, 0, "warm from a neighbour", r);
            end
            // an early end: an unmapped page and a bus error on the root slot
            vpn = vpn_of(c, 1, 3, 6, 9);
            check_walk(0, c, vpn, 0, 1, 0, "unmapped", r);
            if (kind == KIND_S) begin
              bad[({c.s1root, 12'h000} + 56'(vpn[9*(levels-1)+:9]) * 8) >> 3] = 1;
              check_walk(0, c, vpn, 0, 1, 0, "root bus error", r);
            end
          end
        end
      end
    end
  endtask

  // a walk that shares only the level-4 index with a cached path starts at level 3
  task automatic t_level4_hit();
    ctx_t c;
    logic [46:0] va;
    logic [46:0] vb;
    res_t ra;
    addr_q reads;
    for (int kind = 0; kind < 3; kind++) begin
      new_test($sformatf("level-4 walk-cache hit, kind %0d", kind));
      c = kind == KIND_G ? make_ctx(KIND_G, 6, 0, 3, 14'h0066) : make_space(kind, 6, 3, 3, 14'h0066);
      va = {11'd3, 9'd1, 9'd2, 9'd3, 9'd4};
      vb = {11'd3, 9'd9, 9'd2, 9'd3, 9'd4};
      map_page(c, va, 0, F_GDATA);
      map_page(c, vb, 0, F_GDATA);
      check_walk(0, c, va, 0, 0, 0, "warm-up", ra);
      walk(NW - 1, c, vb, 0, 0, r, reads);
      ra = m_walk(c, vb, 0);
      if (r !== ra) fail($sformatf("after a level-4 hit\n  got      %s\n  expected %s", res_text(r), res_text(ra)));
      // The root read of the first stage, or of the g stage for kind G, is skipped. The
      // warm-up walk leaves its level-4 pointer only where a domain holds four entries.
      if (!subsequence(reads, m_reads))
        fail($sformatf("after a level-4 hit: reads%s\n  path %s", reads_text(reads), reads_text(m_reads)));
      if (PWC_ENTRIES / NDOMAINS >= 4 && kind != KIND_VS && reads.size() != m_reads.size() - 1)
        fail($sformatf("no level-4 hit: reads%s\n  path %s", reads_text(reads), reads_text(m_reads)));
      if (PWC_ENTRIES / NDOMAINS >= 4 && kind == KIND_VS && reads.size() >= m_reads.size())
        fail($sformatf("no walk-cache hit: reads%s\n  path %s", reads_text(reads), reads_text(m_reads)));
    end
  endtask

  // 6: the g-stage mxr mark survives a walk-cache hit
  task automatic t_mxr_mark();
    ctx_t c;
    logic [46:0] v1;
    logic [46:0] v2;
    logic [43:0] root;
    for (int s1mode = 1; s1mode <= 2; s1mode++) begin
      new_test($sformatf("mxr mark, s1mode %0d", s1mode));
      c = make_space(KIND_VS, 1, s1mode, 1, 14'h0033);
      root = c.s1root;
      v1 = vpn_of(c, 2, 3, 4, 5);
      v2 = vpn_of(c, 2, 3, 40, 5);
      map_page(c, v1, 0, F_GDATA);
      map_page(c, v2, 0, F_GDATA);
      // the root table page is readable only through gmxr
      mem[g_leaf_slot(c, root)>>3] = pte(g2s[{c.groot, root}], F_GXONLY);
      check_walk(0, c, v1, 1, 0, 1, "gmxr walk", r);
      if (r.status != ST_OK) fail("gmxr walk faulted");
      // hits the marked root entry and caches the next level below it
      check_walk(0, c, v2, 1, 0, 0, "gmxr walk from the walk cache", r);
      if (r.status != ST_OK) fail("second gmxr walk faulted");
      // without gmxr, nothing cached under the root may be used
      check_walk(NW - 1, c, v2, 0, 0, 0, "walk without gmxr", r);
      if (r.status != ST_GPF || !r.implicit) fail("walk without gmxr did not fault on the root read");
      check_walk(0, c, v1, 0, 0, 0, "walk without gmxr", r);
    end
  endtask

  // 7: guests told apart by vmid, 0 and all ones included, and repeated walks
  task automatic t_vmid();
    ctx_t gs[3];
    ctx_t vs[3];
    logic [13:0] ids[3] = '{14'h0000, 14'h0001, 14'h3fff};
    logic [46:0] gpa_vpn;
    logic [46:0] vpn;
    addr_q reads;
    new_test("vmid");
    for (int i = 0; i < 3; i++) begin
      gs[i] = make_ctx(KIND_G, 0, 0, 1, ids[i]);
      vs[i] = make_space(KIND_VS, 0, 1, 1, ids[i]);
      next_gpage = 44'h23400;
    end
    gpa_vpn = vpn_of(gs[0], 0, 4, 5, 6);
    vpn = vpn_of(vs[0], 0, 4, 5, 6);
    for (int i = 0; i < 3; i++) begin
      map_page(gs[i], gpa_vpn, 0, F_GDATA);
      map_page(vs[i], vpn, 0, F_GDATA);
    end
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 3; i++) begin
        check_walk(0, gs[i], gpa_vpn, 0, 0, 0, $sformatf("kind G vmid %04h round %0d", ids[i], round), r);
        // a repeated walk of one page starts at its last level
        walk(0, gs[i], gpa_vpn, 0, 0, r, reads);
        void'(m_walk(gs[i], gpa_vpn, 0));
        if (reads.size() != 1 || reads[0] !== m_reads[m_reads.size()-1])
          fail($sformatf("repeated kind G walk, vmid %04h: reads%s", ids[i], reads_text(reads)));
        check_walk(NW - 1, vs[i], vpn, 0, 0, 0, $sformatf("kind VS vmid %04h round %0d", ids[i], round), r);
        if (r.status != ST_OK) fail("VS walk faulted");
      end
    end
  endtask

  // 8: many inserts of few domains, so every domain replaces its own entries
  task automatic t_replace();
    ctx_t c[3];
    logic [46:0] vpn;
    new_test("replacement");
    for (int i = 0; i < 3; i++) c[i] = make_space(KIND_S, i, 2, 0, 14'h0);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 3; i++) begin
        for (int p = 0; p < 2 * QUOTA + 2; p++) begin
          vpn = vpn_of(c[i], p % 4, p, 2 * p + round, 7);
          if (round == 0) map_page(c[i], vpn, 0, F_GDATA);
          check_walk(p % NW, c[i], vpn, 0, 0, 0, $sformatf("domain %0d page %0d round %0d", i, p, round), r);
        end
      end
    end
  endtask

  // 9: a pointer at level 0 ends the walk with a fault, and nothing is read or
  // translated after it; a constant-time walk pads with reads of the pointer
  task automatic check_no_leaf(int w, ctx_t c, logic [46:0] vpn, bit ct, bit exact, int status,
                               logic [55:0] last, string what);
    addr_q reads;
    check_walk(w, c, vpn, 0, ct, exact, what, r);
    reads = seen[w];
    if (r.status != 2'(status)) fail($sformatf("%s: status %0d, expected %0d", what, r.status, status));
    if (reads.size() == 0 || reads[reads.size()-1] !== last)
      fail($sformatf("%s: last read is not the pointer at %014h\n  reads%s", what, last, reads_text(reads)));
    foreach (reads[k]) begin
      if (reads[k] === last && !ct && k != reads.size() - 1)
        fail($sformatf("%s: pointer read %0d of %0d\n  reads%s", what, k + 1, reads.size(), reads_text(reads)));
    end
  endtask

  task automatic t_no_leaf();
    ctx_t c;
    logic [46:0] vpn;
    logic [46:0] near;
    logic [43:0] next;
    logic [55:0] slot;
    string name;
    for (int kind = 0; kind < 3; kind++) begin
      for (int s1mode = 1; s1mode <= 2; s1mode++) begin
        for (int gmode = kind == KIND_VS ? 0 : 1; gmode <= 2; gmode++) begin
          if (kind == KIND_S && gmode > 1) continue;
          if (kind == KIND_G && s1mode > 1) continue;
          // first-stage pointer to a guest page that the g stage leaves unmapped, then to one it maps
          for (int mapped = 0; mapped < 2; mapped++) begin
            if (mapped == 0 && (kind == KIND_S || kind == KIND_G || gmode == 0)) continue;
            for (int ct = 0; ct < 2; ct++) begin
              name = $sformatf("pointer at level 0, kind %0d, modes %0d/%0d, target %s, ct %0d", kind, s1mode,
                               gmode, mapped ? "mapped" : "unmapped", ct);
              new_test(name);
              c = kind == KIND_G ? make_ctx(KIND_G, 6, 0, gmode, 14'h0066) : make_space(kind, 6, s1mode, gmode, 14'h0066);
              vpn = vpn_of(c, 2, 4, 6, 8);
              near = vpn_of(c, 2, 4, 6, 9);
              map_page(c, near, 0, F_GDATA);
              if (kind == KIND_G) begin
                g_map(c, 44'(vpn), alloc(1), 0, F_PTR);
                slot = g_leaf_slot(c, 44'(vpn));
              end else begin
                if (kind == KIND_S || gmode == 0) next = alloc(1);
                else if (mapped) next = new_table(c);
                else next = 44'h3f000;
                slot = s1_sys(c, s1_map(c, vpn, 0, pte(next, F_PTR)));
              end
              check_no_leaf(0, c, vpn, ct, 1, kind == KIND_G ? ST_GPF : ST_PF, slot, "cold");
              // the pointers above it from the walk cache
              check_walk(0, c, near, 0, 0, 0, "neighbour", r);
              check_no_leaf(NW - 1, c, vpn, ct, 0, kind == KIND_G ? ST_GPF : ST_PF, slot, "warm");
            end
          end
        end
      end
    end
    // g-stage pointer at level 0 under a first-stage table page and under the final gpa
    for (int s1mode = 1; s1mode <= 2; s1mode++) begin
      for (int gmode = 1; gmode <= 2; gmode++) begin
        for (int level = -1; level < levels_of(s1mode); level++) begin
          for (int ct = 0; ct < 2; ct++) begin
            new_test($sformatf("g-stage pointer at level 0, modes %0d/%0d, %s, ct %0d", s1mode, gmode,
                               level < 0 ? "final gpa" : $sformatf("table of level %0d", level), ct));
            c = make_space(KIND_VS, 6, s1mode, gmode, 14'h0067);
            vpn = vpn_of(c, 2, 4, 6, 8);
            map_page(c, vpn, 0, F_GDATA);
            next = level < 0 ? s1_leaf(c, vpn) : s1_table(c, vpn, level);
            slot = g_leaf_slot(c, next);
            mem[slot>>3] = pte(alloc(1), F_PTR);
            check_no_leaf(0, c, vpn, ct, 1, ST_GPF, slot, "cold");
            check_no_leaf(NW - 1, c, vpn, ct, 0, ST_GPF, slot, "again");
          end
        end
      end
    end
  endtask

  // 10: Svnapot sizes. Every walk of a page of the range is checked against the
  // reference walk, and the sizes and low page bits against the rules as well.
  task automatic check_napot(ctx_t c, logic [46:0] vpn, int ct, bit exact, int size, int s1size, string what);
    check_walk(0, c, vpn, 0, ct, exact, what, r);
    if (r.status != ST_OK || r.size != 3'(size) || r.s1size != 3'(s1size))
      fail($sformatf("%s vpn %010h: status %0d sizes %0d/%0d, expected ok %0d/%0d", what, vpn, r.status, r.size,
                     r.s1size, size, s1size));
    if (size == SZ_64K && r.ppn[3:0] != vpn[3:0])
      fail($sformatf("%s vpn %010h: ppn %011h does not end in the page's bits 3:0", what, vpn, r.ppn));
    check_walk(NW - 1, c, vpn, 1, ct, 0, {what, ", again"}, r);
  endtask

  // a NAPOT first-stage leaf in every slot of the range of a vpn
  task automatic s1_map_napot(ctx_t c, logic [46:0] vpn, logic [43:0] base);
    for (int k = 0; k < 16; k++) void'(s1_map(c, {vpn[37:4], 4'(k)}, 0, napot_pte(base, F_DATA)));
  endtask

  task automatic t_napot_sizes();
    ctx_t c;
    logic [46:0] vpn;
    logic [43:0] gregion;
    logic [43:0] gb;
    logic [43:0] sp;
    int pages[3] = '{0, 7, 15};
    string combo[6] = '{"64K over 2M", "2M over 64K", "64K over 64K", "64K over 4K", "4K over 64K", "64K over 1G"};
    int sizes[6] = '{SZ_64K, SZ_64K, SZ_64K, SZ_4K, SZ_4K, SZ_64K};
    int s1sizes[6] = '{SZ_64K, SZ_2M, SZ_64K, SZ_4K, SZ_4K, SZ_64K};
    // first stage alone: kind S, and VS over a bare g stage
    for (int kind = 0; kind < 2; kind++) begin
      for (int s1mode = 1; s1mode <= 2; s1mode++) begin
        for (int ct = 0; ct < 2; ct++) begin
          new_test($sformatf("napot first stage, kind %0d, s1mode %0d, ct %0d", kind, s1mode, ct));
          c = make_space(kind, 2, s1mode, 0, 14'h0024);
          vpn = vpn_of(c, 1, 2, 3, 37);
          s1_map_napot(c, vpn, alloc16());
          foreach (pages[p]) check_napot(c, {vpn[37:4], 4'(pages[p])}, ct, p == 0, SZ_64K, SZ_64K, "napot leaf");
        end
      end
    end
    // kind G
    for (int gmode = 1; gmode <= 2; gmode++) begin
      for (int ct = 0; ct < 2; ct++) begin
        new_test($sformatf("napot kind G, gmode %0d, ct %0d", gmode, ct));
        c = make_ctx(KIND_G, 4, 0, gmode, 14'h0025);
        vpn = vpn_of(c, 1, 2, 3, 41);
        g_map_napot(c, 44'(vpn), alloc16(), F_GDATA);
        foreach (pages[p]) check_napot(c, {vpn[37:4], 4'(pages[p])}, ct, p == 0, SZ_64K, SZ_64K, "napot g leaf");
      end
    end
    // two stages, data away from the table pages (another root slot of the g stage)
    for (int mode = 1; mode <= 2; mode++) begin
      for (int k = 0; k < 6; k++) begin
        for (int ct = 0; ct < 2; ct++) begin
          new_test($sformatf("napot %s, modes %0d/%0d, ct %0d", combo[k], mode, mode, ct));
          c = make_space(KIND_VS, 3, mode, mode, 14'h0026);
          vpn = vpn_of(c, 1, 2, 3, 39);
          gregion = 44'h100000;
          gb = gregion + 44'h1230;
          case (k)
            0: begin
              s1_map_napot(c, vpn, gb);
              sp = (alloc(1024) + 44'h1ff) & ~44'h1ff;
              g_map(c, gb & ~44'h1ff, sp, 1, F_GDATA);
            end
            1: begin
              void'(s1_map(c, vpn, 1, pte(gb & ~44'h1ff, F_DATA)));
              g_map_napot(c, (gb & ~44'h1ff) | 44'(vpn[8:0]), alloc16(), F_GDATA);
            end
            2: begin
              s1_map_napot(c, vpn, gb);
              g_map_napot(c, gb, alloc16(), F_GDATA);
            end
            3: begin
              s1_map_napot(c, vpn, gb);
              for (int q = 0; q < 16; q++) g_map(c, gb | 44'(q), alloc(1), 0, F_GDATA);
            end
            4: begin
              void'(s1_map(c, vpn, 0, pte(gb | 44'h3, F_DATA)));
              g_map_napot(c, gb, alloc16(), F_GDATA);
            end
            default: begin
              s1_map_napot(c, vpn, gb);
              sp = (alloc(44'h80000) + 44'h3ffff) & ~44'h3ffff;
              g_map(c, gb & ~44'h3ffff, sp, 2, F_GDATA);
            end
          endcase
          if (k == 4) check_napot(c, vpn, ct, 1, sizes[k], s1sizes[k], combo[k]);
          else foreach (pages[p]) check_napot(c, {vpn[37:4], 4'(pages[p])}, ct, p == 0, sizes[k], s1sizes[k], combo[k]);
        end
      end
    end
  endtask

  // 11: first-stage tables read through NAPOT g leaves
  task automatic t_napot_tables();
    ctx_t c;
    logic [46:0] vpn;
    logic [43:0] root;
    for (int s1mode = 1; s1mode <= 2; s1mode++) begin
      for (int gmode = 1; gmode <= 2; gmode++) begin
        for (int ct = 0; ct < 2; ct++) begin
          new_test($sformatf("tables under napot g leaves, modes %0d/%0d, ct %0d", s1mode, gmode, ct));
          napot_tables = 1;
          c = make_space(KIND_VS, 5, s1mode, gmode, 14'h0027);
          root = c.s1root;
          vpn = vpn_of(c, 2, 3, 4, 5);
          map_page(c, vpn, 0, F_GDATA);
          check_walk(0, c, vpn, 0, ct, 1, "4 KiB leaf", r);
          if (r.status != ST_OK) fail("walk through napot g leaves faulted");
          vpn = vpn_of(c, 2, 3, 6, 48);
          s1_map_napot(c, vpn, guest_napot(c));
          check_napot(c, vpn, ct, 0, SZ_64K, SZ_64K, "napot over napot tables");
          // the root's range readable only through gmxr, with the walk caches emptied
          g_map_napot(c, root, g2s[{c.groot, root}], F_GXONLY);
          reset_dut();
          check_walk(0, c, vpn, 0, ct, 0, "execute-only root range", r);
          if (r.status != ST_GPF || !r.implicit || r.gpage != 38'(root))
            fail($sformatf("execute-only root range: %s", res_text(r)));
          check_walk(0, c, vpn, 1, ct, 0, "execute-only root range with gmxr", r);
          if (r.status != ST_OK) fail($sformatf("execute-only root range with gmxr: %s", res_text(r)));
        end
      end
    end
  endtask

  // a guest 64 KiB range mapped by a NAPOT g leaf; returns its first guest page
  function automatic logic [43:0] guest_napot(ctx_t c);
    logic [43:0] gp = (next_gpage + 44'hf) & ~44'hf;
    next_gpage = gp + 44'd16;
    g_map_napot(c, gp, alloc16(), F_GDATA);
    return gp;
  endfunction

  // 12: every reserved N encoding at each level and stage
  task automatic check_reserved(ctx_t c, logic [46:0] vpn, int ct, bit exact, int status, bit implicit,
                                string what);
    check_walk(0, c, vpn, 0, ct, exact, what, r);
    if (r.status != 2'(status) || r.implicit != implicit)
      fail($sformatf("%s: %s, expected status %0d implicit %0d", what, res_text(r), status, implicit));
    check_walk(NW - 1, c, vpn, 0, ct, 0, {what, ", again"}, r);
  endtask

  task automatic t_napot_reserved();
    ctx_t c;
    logic [46:0] vpn;
    logic [43:0] gp;
    logic [55:0] slot;
    logic [63:0] e;
    logic [3:0] bad_low[4] = '{4'b0000, 4'b0111, 4'b1001, 4'b1111};
    int levels;
    string name;
    // first stage: kind S, VS over a bare g stage and VS over a g stage
    for (int space = 0; space < 3; space++) begin
      for (int s1mode = 1; s1mode <= 2; s1mode++) begin
        levels = levels_of(s1mode);
        for (int enc = 0; enc < 3; enc++) begin
          for (int level = 0; level < levels; level++) begin
            if (enc != 1 && level == 0) continue;
            if (enc == 1 && level > 0) continue;
            for (int ct = 0; ct < 2; ct++) begin
              name = $sformatf("reserved N, first stage, space %0d, s1mode %0d, %s, level %0d, ct %0d", space, s1mode,
                               enc == 0 ? "leaf" : (enc == 1 ? "ppn[3:0]" : "pointer"), level, ct);
              new_test(name);
              c = make_space(space == 0 ? KIND_S : KIND_VS, 7, s1mode, space == 2 ? 1 : 0, 14'h0028);
              vpn = vpn_of(c, 1, 4, 9, 16 + level);
              map_page(c, vpn, 0, F_GDATA);
              if (enc == 0) begin
                // an aligned leaf above level 0 with N
                e = pte(44'h8000000, F_DATA);
                e[N] = 1;
                void'(s1_map(c, vpn, level, e));
              end else if (enc == 1) begin
                for (int b = 0; b < 4; b++) begin
                  vpn[3:0] = 4'(b * 4 + 1);
                  map_page(c, vpn, 0, F_GDATA);
                  slot = s1_sys(c, {s1_table(c, vpn, 0), 12'h000} + 56'(vpn[8:0]) * 8);
                  e = mem[slot>>3];
                  e[13:10] = bad_low[b];
                  e[N] = 1;
                  mem[slot>>3] = e;
                  if (b < 3) check_reserved(c, vpn, ct, b == 0, ST_PF, 0, $sformatf("ppn[3:0] %04b", bad_low[b]));
                end
              end else begin
                slot = s1_sys(c, {s1_table(c, vpn, level), 12'h000} + 56'(vpn[9*level+:9]) * 8);
                e = mem[slot>>3];
                e[N] = 1;
                mem[slot>>3] = e;
              end
              check_reserved(c, vpn, ct, enc != 1, ST_PF, 0, "reserved N");
            end
          end
        end
      end
    end
    // g stage: kind G and the final gpa of kind VS
    for (int space = 0; space < 2; space++) begin
      for (int gmode = 1; gmode <= 2; gmode++) begin
        levels = levels_of(gmode);
        for (int enc = 0; enc < 3; enc++) begin
          for (int level = 0; level < levels; level++) begin
            if (enc != 1 && level == 0) continue;
            if (enc == 1 && level > 0) continue;
            for (int ct = 0; ct < 2; ct++) begin
              name = $sformatf("reserved N, g stage, %s, gmode %0d, %s, level %0d, ct %0d",
                               space == 0 ? "kind G" : "final gpa", gmode,
                               enc == 0 ? "leaf" : (enc == 1 ? "ppn[3:0]" : "pointer"), level, ct);
              new_test(name);
              if (space == 0) begin
                c = make_ctx(KIND_G, 8, 0, gmode, 14'h0029);
                vpn = vpn_of(c, 1, 4, 9, 20);
                gp = 44'(vpn);
              end else begin
                c = make_space(KIND_VS, 8, 1, gmode, 14'h0029);
                vpn = vpn_of(c, 0, 4, 9, 20);
                // a root slot of its own in both g modes
                gp = 44'h8000000 | 44'(vpn[8:0]);
                void'(s1_map(c, vpn, 0, pte(gp, F_DATA)));
              end
              g_map(c, gp, alloc(1), 0, F_GDATA);
              if (enc == 0) begin
                e = pte(44'h8000000, F_GDATA);
                e[N] = 1;
                g_map_pte(c, gp & ~((44'(1) << (9 * level)) - 1), level, e);
              end else if (enc == 1) begin
                slot = g_leaf_slot(c, gp);
                e = mem[slot>>3];
                e[13:10] = bad_low[ct * 2 + 1];
                e[N] = 1;
                mem[slot>>3] = e;
              end else begin
                slot = g_slot_at(c, gp, level);
                e = mem[slot>>3];
                e[N] = 1;
                mem[slot>>3] = e;
              end
              check_reserved(c, vpn, ct, 1, ST_GPF, 0, "reserved N");
              if (r.gpage != 38'(gp)) fail($sformatf("reserved N: gpa page %010h, expected %010h", r.gpage, gp));
            end
          end
        end
      end
    end
    // g stage on the implicit read of each first-stage table
    for (int gmode = 1; gmode <= 2; gmode++) begin
      levels = levels_of(gmode);
      for (int enc = 0; enc < 3; enc++) begin
        for (int glevel = 0; glevel < levels; glevel++) begin
          if (enc != 1 && glevel == 0) continue;
          if (enc == 1 && glevel > 0) continue;
          for (int tlevel = 0; tlevel < 3; tlevel++) begin
            name = $sformatf("reserved N, implicit read, gmode %0d, %s, g level %0d, table level %0d", gmode,
                             enc == 0 ? "leaf" : (enc == 1 ? "ppn[3:0]" : "pointer"), glevel, tlevel);
            new_test(name);
            c = make_space(KIND_VS, 9, 1, gmode, 14'h002a);
            vpn = vpn_of(c, 0, 5, 10, 21);
            map_page(c, vpn, 0, F_GDATA);
            gp = s1_table(c, vpn, tlevel);
            if (enc == 0) begin
              e = pte(44'h8000000, F_GDATA);
              e[N] = 1;
              g_map_pte(c, gp & ~((44'(1) << (9 * glevel)) - 1), glevel, e);
            end else if (enc == 1) begin
              slot = g_leaf_slot(c, gp);
              e = mem[slot>>3];
              e[13:10] = bad_low[tlevel];
              e[N] = 1;
              mem[slot>>3] = e;
            end else begin
              slot = g_slot_at(c, gp, glevel);
              e = mem[slot>>3];
              e[N] = 1;
              mem[slot>>3] = e;
            end
            check_reserved(c, vpn, tlevel == 1, 1, ST_GPF, 1, "reserved N");
          end
        end
      end
    end
  endtask

  // 13: a leaf with A clear ends an ordinary walk with its bits as read. An implicit read
  // of a g-stage leaf with A clear faults with the a-bit flag, unless the leaf fails another
  // check first.
  task automatic t_a_clear();
    ctx_t c;
    logic [46:0] vpn;
    logic [43:0] gp;
    logic [55:0] slot;
    for (int kind = 0; kind < 3; kind++) begin
      for (int gmode = kind == KIND_G ? 1 : 0; gmode <= (kind == KIND_S ? 0 : 2); gmode++) begin
        for (int ct = 0; ct < 2; ct++) begin
          new_test($sformatf("leaf with A clear, kind %0d, gmode %0d, ct %0d", kind, gmode, ct));
          c = kind == KIND_G ? make_ctx(KIND_G, 5, 0, gmode, 14'h0031) : make_space(kind, 5, 1, gmode, 14'h0031);
          vpn = vpn_of(c, 1, 2, 3, 4);
          if (kind == KIND_G) begin
            map_page(c, vpn, 0, 8'h9f);
            check_walk(0, c, vpn, 0, ct, 1, "kind G leaf", r);
            if (r.status != ST_OK || r.gperm[4]) fail($sformatf("kind G leaf with A clear: %s", res_text(r)));
            continue;
          end
          void'(s1_map(c, vpn, 0, pte(kind == KIND_S || gmode == 0 ? alloc(1) : guest_data(c, F_GDATA), 8'h8f)));
          check_walk(0, c, vpn, 0, ct, 1, "first-stage leaf", r);
          if (r.status != ST_OK || r.s1perm[5] || !r.s1valid || (kind == KIND_VS && gmode != 0 && r.gperm != 0))
            fail($sformatf("first-stage leaf with A clear: %s", res_text(r)));
          if (kind == KIND_S || gmode == 0) continue;
          vpn = vpn_of(c, 1, 2, 3, 5);
          map_page(c, vpn, 0, 8'h9f);
          check_walk(0, c, vpn, 0, ct, 0, "final g leaf", r);
          if (r.status != ST_OK || !r.s1perm[5] || r.gperm[4])
            fail($sformatf("final g leaf with A clear: %s", res_text(r)));
          vpn = vpn_of(c, 1, 2, 9, 6);
          map_page(c, vpn, 0, F_GDATA);
          gp = s1_table(c, vpn, 0);
          slot = g_leaf_slot(c, gp);
          mem[slot>>3] = pte(g2s[{c.groot, gp}], 8'h9f);
          check_walk(0, c, vpn, 0, ct, 0, "table page g leaf", r);
          if (r.status != ST_GPF || !r.implicit || !r.abit)
            fail($sformatf("table page g leaf with A clear: %s", res_text(r)));
          mem[slot>>3] = pte(g2s[{c.groot, gp}], 8'h8f);
          check_walk(NW - 1, c, vpn, 0, ct, 0, "table page g leaf, not a user page", r);
          if (r.status != ST_GPF || !r.implicit || r.abit)
            fail($sformatf("table page g leaf with A and U clear: %s", res_text(r)));
        end
      end
    end
  endtask

  // address of the g-stage slot of a guest page at a level of its walk
  function automatic logic [55:0] g_slot_at(ctx_t c, logic [43:0] gpage, int level);
    int levels = levels_of(c.gmode);
    logic [55:0] tbl = {c.groot[43:2], 2'b00, 12'h000};
    logic [63:0] e;
    for (int l = levels - 1; l > level; l--) begin
      e = rd(tbl + 56'(index_of(gpage, l, l == levels - 1, 1) * 8));
      tbl = {e[53:10], 12'h000};
    end
    return tbl + 56'(index_of(gpage, level, level == levels - 1, 1) * 8);
  endfunction

  initial begin
    errors = 0;
    done = 0;
    cycle = 0;
    latency = 3;
    rst = 1;
    s_walk_valid = '0;
    s_walk_req = '0;
    m_wres_ready = '1;
    arready = 1;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    fence_valid = 0;
    fence = '0;
    dflush_valid = 0;
    dflush = '0;
    exp_walk = '0;
    exp_walk_dom = '0;
    exp_pte = 0;
    exp_pte_dom = '0;
    pte_events = 0;
    wait (start);
    if (only_case >= 0 && only_case != CASE_ID) begin
      done = 1;
    end else begin
      t_bare();
      t_gpf();
      t_ct();
      t_level4_hit();
      t_mxr_mark();
      t_vmid();
      t_replace();
      t_hold();
      t_fence_sweep();
      t_no_leaf();
      t_napot_sizes();
      t_napot_tables();
      t_napot_reserved();
      t_a_clear();
      $display("directed case %0d (NWALKERS=%0d PWC_ENTRIES=%0d NDOMAINS=%0d): %0d cycles, %0d reads, %0d errors",
               CASE_ID, NWALKERS, PWC_ENTRIES, NDOMAINS, cycle, pte_events, errors);
      done = 1;
    end
  end

endmodule
