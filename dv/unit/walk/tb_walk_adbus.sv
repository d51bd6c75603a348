`include "gcr_defs.vh"

// Private walks with updates on several walkers at once, through the walker pool and its
// AXI master. The slave stalls AW and W apart, answers out of order across IDs and keeps an
// exclusive monitor per ID; every write is checked against the value planted in the leaf.
module tb_walk_adbus #(
  parameter int NWALKERS    = 4,
  parameter int NDOMAINS    = 16,
  parameter int PWC_ENTRIES = 16,
  parameter int CASE_ID     = 31
) (
  input  logic clk,
  input  int   seed,
  input  int   scale,
  input  int   only_case,
  input  logic start,
  output logic done,
  output int   errors
);

  localparam int NW = NWALKERS;
  localparam int IDS = 1 << `GCR_AXI_ID_W;
  localparam int KIND_S = 0;
  localparam int KIND_G = 2;
  localparam int V = 0, R = 1, W = 2, X = 3, U = 4, G = 5, A = 6, D = 7;
  localparam int ACC_FETCH = 0, ACC_LOAD = 1, ACC_STORE = 2;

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

  typedef struct {
    int          kind;
    int          dom;
    logic [15:0] asid;
    logic [13:0] vmid;
    int          mode;
    logic [43:0] root;
  } ctx_t;

  typedef struct {
    logic [55:0] addr;
    logic [63:0] data;
  } write_t;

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
  logic [3:0]                arcache;
  logic                      arlock;
  logic                      rvalid;
  logic                      rready;
  logic [2:0]                rid;
  logic [63:0]               rdata;
  logic [1:0]                rresp;
  logic                      awvalid;
  logic                      awready;
  logic [2:0]                awid;
  logic [55:0]               awaddr;
  logic [7:0]                awlen;
  logic [2:0]                awsize;
  logic [1:0]                awburst;
  logic [2:0]                awprot;
  logic [3:0]                awcache;
  logic                      awlock;
  logic                      wvalid;
  logic                      wready;
  logic [63:0]               wdata;
  logic [7:0]                wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic [2:0]                bid;
  logic [1:0]                bresp;
  logic                      walk_hold;
  logic                      walk_write_wait;
  logic [NW-1:0]             stat_walk;
  logic [NW*`GCR_DOM_W-1:0]  stat_walk_domain;
  logic                      stat_pte;
  logic [`GCR_DOM_W-1:0]     stat_pte_domain;
  logic [NW-1:0]             stat_adwrite;
  logic [NW*`GCR_DOM_W-1:0]  stat_adwrite_domain;
  logic [NW-1:0]             stat_adretry;
  logic [NW*`GCR_DOM_W-1:0]  stat_adretry_domain;

  gcr_walkers #(
    .NWALKERS   (NWALKERS),
    .NDOMAINS   (NDOMAINS),
    .PWC_ENTRIES(PWC_ENTRIES)
  ) u_dut (
    .clk                (clk),
    .rst                (rst),
    .s_walk_valid       (s_walk_valid),
    .s_walk_ready       (s_walk_ready),
    .s_walk_req         (s_walk_req),
    .m_wres_valid       (m_wres_valid),
    .m_wres_ready       (m_wres_ready),
    .m_wres             (m_wres),
    .m_axi_arvalid      (arvalid),
    .m_axi_arready      (arready),
    .m_axi_arid         (arid),
    .m_axi_araddr       (araddr),
    .m_axi_arlen        (arlen),
    .m_axi_arsize       (arsize),
    .m_axi_arburst      (arburst),
    .m_axi_arprot       (arprot),
    .m_axi_arcache      (arcache),
    .m_axi_arlock       (arlock),
    .m_axi_rvalid       (rvalid),
    .m_axi_rready       (rready),
    .m_axi_rid          (rid),
    .m_axi_rdata        (rdata),
    .m_axi_rresp        (rresp),
    .m_axi_rlast        (1'b1),
    .m_axi_awvalid      (awvalid),
    .m_axi_awready      (awready),
    .m_axi_awid         (awid),
    .m_axi_awaddr       (awaddr),
    .m_axi_awlen        (awlen),
    .m_axi_awsize       (awsize),
    .m_axi_awburst      (awburst),
    .m_axi_awprot       (awprot),
    .m_axi_awcache      (awcache),
    .m_axi_awlock       (awlock),
    .m_axi_wvalid       (wvalid),
    .m_axi_wready       (wready),
    .m_axi_wdata        (wdata),
    .m_axi_wstrb        (wstrb),
    .m_axi_wlast        (wlast),
    .m_axi_bvalid       (bvalid),
    .m_axi_bready       (bready),
    .m_axi_bid          (bid),
    .m_axi_bresp        (bresp),
    .flush_fence_valid  (1'b0),
    .flush_fence        ({`GCR_FENCE_W{1'b0}}),
    .flush_domain_valid (1'b0),
    .flush_domains      ({NDOMAINS{1'b0}}),
    .walk_hold          (walk_hold),
    .walk_write_wait    (walk_write_wait),
    .stat_walk          (stat_walk),
    .stat_walk_domain   (stat_walk_domain),
    .stat_pte           (stat_pte),
    .stat_pte_domain    (stat_pte_domain),
    .stat_adwrite       (stat_adwrite),
    .stat_adwrite_domain(stat_adwrite_domain),
    .stat_adretry       (stat_adretry),
    .stat_adretry_domain(stat_adretry_domain)
  );

  string test_name;
  longint cycle;

  function automatic void fail(string what);
    errors++;
    $error("bus update case %0d (NWALKERS=%0d) %s: %s", CASE_ID, NWALKERS, test_name, what);
  endfunction

  function automatic string res_text(res_t r);
    return $sformatf({"st=%0d ppn=%011h size=%0d s1size=%0d s1perm=%07b gperm=%06b gpage=%010h impl=%0d ",
                      "s1v=%0d implw=%0d abit=%0d uretry=%0d"}, r.status, r.ppn, r.size, r.s1size, r.s1perm,
                     r.gperm, r.gpage, r.implicit, r.s1valid, r.implw, r.abit, r.uretry);
  endfunction

  // ---------------------------------------------------------------------
  // random numbers (xorshift64*)
  longint unsigned rng;

  function automatic longint unsigned rnd();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return rng * 64'h2545F4914F6CDD1D;
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(rnd() % longint'(hi - lo + 1));
  endfunction

  function automatic bit chance(int permille);
    return int'(rnd() % 1000) < permille;
  endfunction

  // ---------------------------------------------------------------------
  // memory and table builders; each walker owns its own tables
  logic [63:0] mem[longint unsigned];
  logic [63:0] expected_mem[longint unsigned];
  logic [43:0] next_page;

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

  function automatic void plant(logic [55:0] a, logic [63:0] e);
    mem[a>>3] = e;
    expected_mem[a>>3] = e;
  endfunction

  // index of a level; the top index of a g stage is two bits wider
  function automatic longint unsigned index_of(ctx_t c, logic [46:0] vpn, int level);
    int levels = c.mode + 2;
    longint unsigned mask = (c.kind == KIND_G && level == levels - 1) ? 64'h7ff : 64'h1ff;
    return (vpn >> (9 * level)) & mask;
  endfunction

  // leaf slot of a 4 KiB page, pointers made on the way
  function automatic logic [55:0] leaf_slot(ctx_t c, logic [46:0] vpn);
    int levels = c.mode + 2;
    logic [55:0] tbl = {c.root, 12'h000};
    logic [55:0] slot;
    logic [63:0] e;
    for (int l = levels - 1; l > 0; l--) begin
      slot = tbl + 56'(index_of(c, vpn, l) * 8);
      e = rd(slot);
      if (!e[V]) begin
        e = pte(alloc(1), 8'h01);
        plant(slot, e);
      end
      tbl = {e[53:10], 12'h000};
    end
    return tbl + 56'(index_of(c, vpn, 0) * 8);
  endfunction

  function automatic ctx_t make_ctx(int w, int kind, int mode);
    ctx_t c;
    c.kind = kind;
    c.dom = (2 * w + kind) % NDOMAINS;
    c.asid = 16'h0200 + 16'(w);
    c.vmid = 14'h0030 + 14'(w);
    c.mode = mode;
    // a g-stage root spans four pages
    c.root = (alloc(8) + 44'd3) & ~44'd3;
    return c;
  endfunction

  function automatic logic [`GCR_WREQ_W-1:0] pack(ctx_t c, logic [46:0] vpn, int acc, bit adue, bit gadue,
                                                  bit private_walk, int bank, int entry);
    logic [`GCR_WREQ_W-1:0] q = '0;
    logic [`GCR_PACC_W-1:0] p = '0;
    logic [3:0] mode_code[4] = '{`GCR_MODE_BARE, `GCR_MODE_SV39, `GCR_MODE_SV48, `GCR_MODE_SV57};
    q[`GCR_CTX_VPN] = vpn;
    q[`GCR_CTX_KIND] = 2'(c.kind);
    q[`GCR_CTX_ASID] = c.kind == KIND_G ? 16'h0 : c.asid;
    q[`GCR_CTX_VMID] = c.vmid;
    q[`GCR_CTX_DOM] = 4'(c.dom);
    if (c.kind == KIND_G) begin
      q[`GCR_CTX_GMODE] = mode_code[c.mode];
      q[`GCR_CTX_GPPN] = c.root;
    end else begin
      q[`GCR_CTX_S1MODE] = mode_code[c.mode];
      q[`GCR_CTX_S1PPN] = c.root;
    end
    q[`GCR_WREQ_BANK] = 2'(bank);
    q[`GCR_WREQ_ENTRY] = 3'(entry);
    p[`GCR_PACC_ACC] = 2'(acc);
    p[`GCR_PACC_PRIV] = `GCR_PRIV_S;
    p[`GCR_PACC_ADUE] = adue;
    p[`GCR_PACC_GADUE] = gadue;
    p[`GCR_PACC_PRIVATE] = private_walk;
    q[`GCR_WREQ_PACC] = p;
    return q;
  endfunction

  // ---------------------------------------------------------------------
  // expected bus traffic of each walker's current walk
  logic [55:0] want_xread[NW][$];
  write_t      want_write[NW][$];
  bit          lose_next[IDS];
  int          adwrite_events[NW];
  int          adretry_events[NW];
  int          cur_dom[NW];

  // slave state
  int          aw_permille;
  int          w_permille;
  int          lat_max;
  bit          read_open[IDS];
  bit          read_lock[IDS];
  logic [55:0] read_addr[IDS];
  longint      read_due[IDS];
  bit          write_open[IDS];
  logic [55:0] write_addr[IDS];
  logic [63:0] write_data[IDS];
  longint      write_due[IDS];
  bit          monitor_valid[IDS];
  logic [55:0] monitor_addr[IDS];
  int          aw_taken[$];
  logic [55:0] aw_taken_addr[$];
  logic [63:0] w_taken[$];
  int          writes_seen;
  int          writes_lost;

  // payload held while waiting for its handshake
  bit          aw_wait;
  logic [79:0] aw_held;
  bit          w_wait;
  logic [72:0] w_held;

  // a write with both halves taken: check it against the walker's next expected write
  function automatic void pair_write();
    int id = aw_taken.pop_front();
    logic [55:0] a = aw_taken_addr.pop_front();
    logic [63:0] data = w_taken.pop_front();
    write_t want;
    if (id >= NW) begin
      fail($sformatf("write with awid %0d", id));
      return;
    end
    if (write_open[id]) fail($sformatf("walker %0d: a second write before the b of the first", id));
    if (want_write[id].size() == 0) begin
      fail($sformatf("walker %0d: unexpected write %016h to %014h", id, data, a));
    end else begin
      want = want_write[id].pop_front();
      if (a !== want.addr || data !== want.data)
        fail($sformatf("walker %0d: write %016h to %014h, expected %016h to %014h", id, data, a, want.data,
                       want.addr));
    end
    write_open[id] = 1;
    write_addr[id] = a;
    write_data[id] = data;
    write_due[id] = cycle + range(0, lat_max);
    writes_seen++;
  endfunction

  always @(posedge clk) begin
    int pick;
    int ready_ids[$];
    cycle++;
    if (rst) begin
      for (int i = 0; i < IDS; i++) begin
        read_open[i] = 0;
        write_open[i] = 0;
        monitor_valid[i] = 0;
      end
      aw_taken.delete();
      aw_taken_addr.delete();
      w_taken.delete();
      aw_wait = 0;
      w_wait = 0;
      rvalid <= 0;
      bvalid <= 0;
    end else begin
      if (!rready || !bready) fail("rready or bready low out of reset");

      // events, for the walker's own domain
      for (int i = 0; i < NW; i++) begin
        if (stat_adwrite[i]) begin
          adwrite_events[i]++;
          if (int'(stat_adwrite_domain[i*`GCR_DOM_W+:`GCR_DOM_W]) != cur_dom[i]) fail("domain of a write event");
        end
        if (stat_adretry[i]) begin
          adretry_events[i]++;
          if (int'(stat_adretry_domain[i*`GCR_DOM_W+:`GCR_DOM_W]) != cur_dom[i]) fail("domain of a retry event");
        end
      end

      // read address
      if (arvalid && arready) begin
        if (arid >= NW) fail($sformatf("arid %0d", arid));
        else if (read_open[arid] || write_open[arid]) fail($sformatf("walker %0d: a second access out", arid));
        if (arlen != 0 || arsize != 3 || arburst != 1 || arprot != 3'b001 || arcache != 4'b0011)
          fail("ar attributes");
        if (arlock) begin
          if (arid < NW && want_xread[arid].size() == 0)
            fail($sformatf("walker %0d: unexpected exclusive read", arid));
          else if (arid < NW && araddr !== want_xread[arid].pop_front())
            fail($sformatf("walker %0d: exclusive read of %014h", arid, araddr));
        end
        read_open[arid] = 1;
        read_lock[arid] = arlock;
        read_addr[arid] = araddr;
        read_due[arid] = cycle + range(0, lat_max);
      end

      // write address and data, each held stable until taken
      if (aw_wait && (!awvalid || {awid, awaddr, awlen, awsize, awburst, awprot, awcache, awlock} !== aw_held))
        fail("awvalid or the aw payload changed before awready");
      if (w_wait && (!wvalid || {wdata, wstrb, wlast} !== w_held))
        fail("wvalid or the w payload changed before wready");
      aw_wait = awvalid && !awready;
      aw_held = {awid, awaddr, awlen, awsize, awburst, awprot, awcache, awlock};
      w_wait = wvalid && !wready;
      w_held = {wdata, wstrb, wlast};
      if (awvalid && awready) begin
        if (awlen != 0 || awsize != 3 || awburst != 1 || awprot != 3'b001 || awcache != 4'b0011 || !awlock)
          fail($sformatf("aw attributes len %0d size %0d burst %0d prot %03b cache %04b lock %0b", awlen, awsize,
                         awburst, awprot, awcache, awlock));
        aw_taken.push_back(awid);
        aw_taken_addr.push_back(awaddr);
      end
      if (wvalid && wready) begin
        if (wstrb != 8'hff || !wlast) fail($sformatf("w attributes strb %02h last %0b", wstrb, wlast));
        w_taken.push_back(wdata);
      end
      while (aw_taken.size() > 0 && w_taken.size() > 0) pair_write();

      // one read beat, any id whose data is due
      rvalid <= 0;
      ready_ids.delete();
      for (int i = 0; i < IDS; i++) if (read_open[i] && read_due[i] <= cycle) ready_ids.push_back(i);
      if (ready_ids.size() > 0) begin
        pick = ready_ids[range(0, ready_ids.size() - 1)];
        read_open[pick] = 0;
        rvalid <= 1;
        rid <= 3'(pick);
        rdata <= rd(read_addr[pick]);
        if (read_lock[pick]) begin
          rresp <= `GCR_RESP_EXOKAY;
          monitor_valid[pick] = 1;
          monitor_addr[pick] = read_addr[pick];
        end else begin
          rresp <= `GCR_RESP_OKAY;
        end
      end

      // one write response, any id whose response is due
      bvalid <= 0;
      ready_ids.delete();
      for (int i = 0; i < IDS; i++) if (write_open[i] && write_due[i] <= cycle) ready_ids.push_back(i);
      if (ready_ids.size() > 0) begin
        pick = ready_ids[range(0, ready_ids.size() - 1)];
        write_open[pick] = 0;
        // another master's store to the line takes the monitor first
        if (lose_next[pick]) begin
          monitor_valid[pick] = 0;
          lose_next[pick] = 0;
        end
        bvalid <= 1;
        bid <= 3'(pick);
        if (monitor_valid[pick] && monitor_addr[pick] == write_addr[pick]) begin
          bresp <= `GCR_RESP_EXOKAY;
          mem[write_addr[pick]>>3] = write_data[pick];
          for (int i = 0; i < IDS; i++) if (monitor_addr[i] == write_addr[pick]) monitor_valid[i] = 0;
        end else begin
          bresp <= `GCR_RESP_OKAY;
          writes_lost++;
        end
        monitor_valid[pick] = 0;
      end
    end
    arready <= chance(700);
    awready <= chance(aw_permille);
    wready <= chance(w_permille);
  end

  // ---------------------------------------------------------------------
  // one walker's walks: a fresh leaf each, an update where the rules ask for one
  bit stop;

  task automatic walker(int w, ctx_t cs, ctx_t cg, int count);
    ctx_t c;
    logic [46:0] vpn;
    logic [55:0] slot;
    logic [63:0] leaf;
    logic [63:0] after;
    logic [7:0] flags;
    int acc;
    bit private_walk;
    bit adue;
    bit gadue;
    bit update;
    bit lose;
    int writes_before;
    int retries_before;
    int waited;
    int entry;
    write_t want;
    string name;
    res_t expected;
    res_t got;
    logic [`GCR_WRES_W-1:0] result;
    repeat (range(0, 6)) @(posedge clk);
    for (int n = 0; n < count && !stop; n++) begin
      c = chance(500) ? cs : cg;
      vpn = {11'b0, 9'(1 + w), 9'(1 + n / 16), 9'(5 + (n % 16) * 31)};
      slot = leaf_slot(c, vpn);
      acc = range(ACC_FETCH, ACC_STORE);
      // every permission the access needs, U as the stage wants it, A and D at random
      flags = c.kind == KIND_G ? 8'h1f : 8'h0f;
      flags[G] = c.kind != KIND_G && chance(300);
      flags[A] = chance(300);
      flags[D] = chance(400);
      leaf = pte(alloc(1), flags);
      plant(slot, leaf);
      private_walk = chance(850);
      adue = c.kind == KIND_S ? 1'b1 : chance(500);
      gadue = c.kind == KIND_G ? 1'b1 : chance(500);
      update = private_walk && (!leaf[A] || (acc == ACC_STORE && !leaf[D]));
      lose = update && chance(250);

      // the value written: A, and D for a store
      after = leaf;
      if (update) begin
        after[A] = 1;
        if (acc == ACC_STORE) after[D] = 1;
        want.addr = slot;
        want.data = after;
        for (int k = 0; k <= int'(lose); k++) begin
          want_xread[w].push_back(slot);
          want_write[w].push_back(want);
        end
        expected_mem[slot>>3] = after;
      end
      lose_next[w] = lose;

      expected = '0;
      expected.status = 2'd0;
      expected.ppn = after[53:10];
      if (c.kind == KIND_G) begin
        expected.gperm = {after[D], after[A], after[U], after[X], after[W], after[R]};
        expected.gpage = vpn;
      end else begin
        expected.s1perm = {after[D], after[A], after[G], after[U], after[X], after[W], after[R]};
        expected.s1valid = 1;
      end

      name = $sformatf("walker %0d walk %0d kind %0d access %0d private %0b leaf %02h", w, n, c.kind, acc,
                       private_walk, flags);
      writes_before = adwrite_events[w];
      retries_before = adretry_events[w];
      entry = range(0, 7);
      cur_dom[w] = c.dom;
      s_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W] <= pack(c, vpn, acc, adue, gadue, private_walk, w % 4, entry);
      s_walk_valid[w] <= 1;
      do @(posedge clk); while (!s_walk_ready[w]);
      s_walk_valid[w] <= 0;
      waited = 0;
      while (!(m_wres_valid[w] && m_wres_ready[w])) begin
        @(posedge clk);
        if (++waited > 4000) begin
          fail({name, ": no result"});
          stop = 1;
          return;
        end
      end
      result = m_wres[w*`GCR_WRES_W+:`GCR_WRES_W];
      got = result[`GCR_WRES_XRES];
      if (got !== expected)
        fail($sformatf("%s: result\n  got      %s\n  expected %s", name, res_text(got), res_text(expected)));
      if (int'(result[`GCR_WRES_BANK]) != w % 4 || int'(result[`GCR_WRES_ENTRY]) != entry)
        fail({name, ": bank or entry"});
      // the result leaves only after the last write's response
      if (write_open[w]) fail({name, ": result before the write response"});
      if (want_xread[w].size() != 0 || want_write[w].size() != 0)
        fail($sformatf("%s: %0d exclusive reads and %0d writes missing", name, want_xread[w].size(),
                       want_write[w].size()));
      if (rd(slot) !== after)
        fail($sformatf("%s: leaf %016h after the walk, expected %016h", name, rd(slot), after));
      if (adwrite_events[w] - writes_before != int'(update) || adretry_events[w] - retries_before != int'(lose))
        fail($sformatf("%s: %0d write and %0d retry events", name, adwrite_events[w] - writes_before,
                       adretry_events[w] - retries_before));
      want_xread[w].delete();
      want_write[w].delete();
      @(posedge clk);
    end
  endtask

  task automatic t_walkers(int count, int stall);
    ctx_t cs[NW];
    ctx_t cg[NW];
    test_name = $sformatf("stall %0d", stall);
    @(posedge clk);
    rst <= 1;
    s_walk_valid <= '0;
    repeat (3) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    mem.delete();
    expected_mem.delete();
    next_page = 44'h90000;
    // aw and w stalled apart: each lane on its own, or both lanes busy
    case (stall)
      0: begin
        aw_permille = 150;
        w_permille = 800;
      end
      1: begin
        aw_permille = 850;
        w_permille = 150;
      end
      default: begin
        aw_permille = 400;
        w_permille = 400;
      end
    endcase
    lat_max = 4;
    writes_seen = 0;
    writes_lost = 0;
    for (int w = 0; w < NW; w++) begin
      cs[w] = make_ctx(w, KIND_S, range(1, 3));
      cg[w] = make_ctx(w, KIND_G, range(1, 3));
      want_xread[w].delete();
      want_write[w].delete();
    end
    for (int w = 0; w < NW; w++) begin
      automatic int k = w;
      fork
        walker(k, cs[k], cg[k], count);
      join_none
    end
    wait fork;
    repeat (8) @(posedge clk);
    if (aw_taken.size() != 0 || w_taken.size() != 0)
      fail($sformatf("%0d aw and %0d w transfers without their other half", aw_taken.size(), w_taken.size()));
    if (mem.num() != expected_mem.num()) fail("memory size after the walks");
    foreach (mem[a]) if (!expected_mem.exists(a) || mem[a] !== expected_mem[a])
      fail($sformatf("memory at %014h: %016h", a << 3, mem[a]));
    if (writes_seen == 0 || writes_lost == 0) fail("no write or no lost monitor");
  endtask

  initial begin
    errors = 0;
    done = 0;
    cycle = 0;
    stop = 0;
    rst = 1;
    s_walk_valid = '0;
    s_walk_req = '0;
    m_wres_ready = '1;
    rvalid = 0;
    rdata = '0;
    rresp = '0;
    rid = '0;
    bvalid = 0;
    bresp = '0;
    bid = '0;
    arready = 0;
    awready = 0;
    wready = 0;
    aw_permille = 500;
    w_permille = 500;
    lat_max = 4;
    for (int i = 0; i < IDS; i++) lose_next[i] = 0;
    for (int i = 0; i < NW; i++) begin
      adwrite_events[i] = 0;
      adretry_events[i] = 0;
      cur_dom[i] = 0;
    end
    wait (start);
    rng = 64'hD1B54A32D192ED03 ^ (longint'(seed) << 8) ^ longint'(CASE_ID + 1);
    if (only_case >= 0 && only_case != CASE_ID) begin
      done = 1;
    end else begin
      for (int stall = 0; stall < 3 && !stop; stall++) t_walkers(24 * scale, stall);
      $display("bus update case %0d: %0d cycles, %0d writes, %0d lost monitors, %0d errors", CASE_ID, cycle,
               writes_seen, writes_lost, errors);
      done = 1;
    end
  end

endmodule
