`include "gcr_defs.vh"

// G-stage MXR history of L2 entries: an entry filled by a walk with gmxr set
// serves only lookups with gmxr set (kinds VS and G), for the set array and
// the superpage array. The walks are answered by this testbench.
module tb_walk_l2mxr (
  input  logic clk,
  input  int   only_case,
  input  logic start,
  output logic done,
  output int   errors
);

  localparam int CASE_ID = 30;
  localparam int NCORES = 2;
  localparam int L2_ENTRIES = 512;
  localparam int L2_WAYS = 4;
  localparam int NWALKERS = 2;
  localparam int NDOMAINS = 2;
  localparam int SP_ENTRIES = 16;
  localparam int BANKS = `GCR_NBANKS;
  localparam int WAITERS = 4 * NCORES;
  localparam int REQ_W = `GCR_L2REQ_W;
  localparam int RSP_W = `GCR_L2RSP_W;
  localparam int KIND_S = 0;
  localparam int KIND_VS = 1;
  localparam int KIND_G = 2;

  logic                          rst;
  logic [BANKS-1:0]              s_req_valid;
  logic [BANKS-1:0]              s_req_ready;
  logic [BANKS*REQ_W-1:0]        s_req;
  logic [BANKS-1:0]              m_out_valid;
  logic [BANKS*RSP_W-1:0]        m_out_rsp;
  logic [BANKS*WAITERS-1:0]      m_out_waiters;
  logic [BANKS*WAITERS-1:0]      m_out_taken;
  logic [BANKS-1:0]              m_wake_valid;
  logic [BANKS*`GCR_DOM_W-1:0]   m_wake_domain;
  logic [NWALKERS-1:0]           m_walk_valid;
  logic [NWALKERS-1:0]           m_walk_ready;
  logic [NWALKERS*`GCR_WREQ_W-1:0] m_walk_req;
  logic [NWALKERS-1:0]           s_wres_valid;
  logic [NWALKERS-1:0]           s_wres_ready;
  logic [NWALKERS*`GCR_WRES_W-1:0] s_wres;

  gcr_l2tlb #(
    .NCORES    (NCORES),
    .L2_ENTRIES(L2_ENTRIES),
    .L2_WAYS   (L2_WAYS),
    .NWALKERS  (NWALKERS),
    .NDOMAINS  (NDOMAINS),
    .SP_ENTRIES(SP_ENTRIES)
  ) u_dut (
    .clk               (clk),
    .rst               (rst),
    .s_req_valid       (s_req_valid),
    .s_req_ready       (s_req_ready),
    .s_req             (s_req),
    .m_out_valid       (m_out_valid),
    .m_out_rsp         (m_out_rsp),
    .m_out_waiters     (m_out_waiters),
    .m_out_taken       (m_out_taken),
    .m_wake_valid      (m_wake_valid),
    .m_wake_domain     (m_wake_domain),
    .m_walk_valid      (m_walk_valid),
    .m_walk_ready      (m_walk_ready),
    .m_walk_req        (m_walk_req),
    .s_wres_valid      (s_wres_valid),
    .s_wres_ready      (s_wres_ready),
    .s_wres            (s_wres),
    .key_valid         ({NDOMAINS{1'b1}}),
    .key_gen           ({NDOMAINS * `GCR_KEYGEN_W{1'b0}}),
    .way_mask          ({NDOMAINS * L2_WAYS{1'b1}}),
    .flush_domain_valid(1'b0),
    .flush_domains     ({NDOMAINS{1'b0}}),
    .flush_fence_valid (1'b0),
    .flush_fence       ({`GCR_FENCE_W{1'b0}}),
    .mop_valid         ({`GCR_NBANKS{1'b0}}),
    .mop_ready         (),
    .mop_set           ({`GCR_NBANKS * $clog2(L2_ENTRIES / L2_WAYS / 4) {1'b0}}),
    .mop_slots         ({`GCR_NBANKS * NCORES * `GCR_FENCE_SLOTS{1'b0}}),
    .mop_busy          (),
    .fence_filters     ({NCORES * `GCR_FENCE_SLOTS * `GCR_FENCE_W{1'b0}}),
    .fence_active      ({NCORES * `GCR_FENCE_SLOTS{1'b0}}),
    .lookup_block      (1'b0),
    .stat_lookup       (),
    .stat_hit          (),
    .stat_retry        (),
    .stat_drop         (),
    .stat_domain       (),
    .stat_drop_domain  ()
  );

  string test_name;

  function automatic void fail(string what);
    errors++;
    $error("l2 gmxr case: %s: %s", test_name, what);
  endfunction

  // every response is taken by its waiter at once
  for (genvar b = 0; b < BANKS; b++) begin : g_take
    assign m_out_taken[b*WAITERS+:WAITERS] = m_out_valid[b] ? m_out_waiters[b*WAITERS+:WAITERS] : '0;
  end

  function automatic logic [REQ_W-1:0] make_req(int kind, logic [46:0] vpn, bit gmxr, int bank);
    logic [REQ_W-1:0] q = '0;
    logic [`GCR_CTX_W-1:0] c = '0;
    c[`GCR_CTX_VPN] = vpn;
    c[`GCR_CTX_KIND] = 2'(kind);
    c[`GCR_CTX_ASID] = 16'h0042;
    c[`GCR_CTX_VMID] = kind == KIND_S ? 14'h0 : 14'h0123;
    c[`GCR_CTX_DOM] = 4'd1;
    c[`GCR_CTX_GMXR] = gmxr;
    c[`GCR_CTX_S1MODE] = kind == KIND_G ? `GCR_MODE_BARE : `GCR_MODE_SV39;
    c[`GCR_CTX_S1PPN] = 44'h1000;
    c[`GCR_CTX_GMODE] = kind == KIND_S ? `GCR_MODE_BARE : `GCR_MODE_SV39;
    c[`GCR_CTX_GPPN] = 44'h2000;
    q[`GCR_L2REQ_CTX] = c;
    q[`GCR_L2REQ_SET] = 9'(vpn[13:9] ^ vpn[4:0]);
    q[`GCR_L2REQ_BANK] = 2'(bank);
    q[`GCR_L2REQ_SRC] = 6'd0;
    return q;
  endfunction

  function automatic logic [`GCR_XRES_W-1:0] make_res(int kind, logic [43:0] ppn, int size);
    logic [`GCR_XRES_W-1:0] x = '0;
    x[`GCR_XRES_STATUS] = `GCR_ST_OK;
    x[`GCR_XRES_PPN] = ppn;
    // size 0 is a 4 KiB page and size 1 a 2 MiB one
    x[`GCR_XRES_SIZE] = size ? `GCR_SIZE_2M : `GCR_SIZE_4K;
    x[`GCR_XRES_S1SIZE] = size ? `GCR_SIZE_2M : `GCR_SIZE_4K;
    x[`GCR_XRES_S1PERM] = 7'b1100111;
    x[`GCR_XRES_GPERM] = kind == KIND_S ? 6'b0 : 6'b111111;
    x[`GCR_XRES_S1VALID] = kind != KIND_G;
    return x;
  endfunction

  // one lookup; a walk it starts is answered with ppn; walked tells which happened
  task automatic lookup(int kind, logic [46:0] vpn, bit gmxr, logic [43:0] ppn, int size, output bit walked,
                        output logic [43:0] got_ppn);
    int bank = int'(vpn[1:0]);
    logic [RSP_W-1:0] rsp;
    logic [`GCR_WREQ_W-1:0] wreq;
    int waited = 0;
    walked = 0;
    got_ppn = '0;
    s_req[bank*REQ_W+:REQ_W] <= make_req(kind, vpn, gmxr, bank);
    s_req_valid[bank] <= 1;
    do @(posedge clk); while (!s_req_ready[bank]);
    s_req_valid[bank] <= 0;
    forever begin
      @(posedge clk);
      if (++waited > 500) begin
        fail("no response");
        return;
      end
      for (int w = 0; w < NWALKERS; w++) begin
        if (m_walk_valid[w] && m_walk_ready[w]) begin
          wreq = m_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W];
          if (wreq[`GCR_CTX_GMXR] !== gmxr || wreq[`GCR_CTX_VPN] !== vpn) fail("walk of another context");
          walked = 1;
          s_wres[w*`GCR_WRES_W+:`GCR_WRES_W] <= {wreq[`GCR_WREQ_ENTRY], wreq[`GCR_WREQ_BANK], make_res(kind, ppn, size)};
          s_wres_valid[w] <= 1;
        end
        if (s_wres_valid[w] && s_wres_ready[w]) s_wres_valid[w] <= 0;
      end
      if (m_out_valid[bank]) begin
        rsp = m_out_rsp[bank*RSP_W+:RSP_W];
        if (rsp[`GCR_L2RSP_RETRY]) fail("retry");
        if (rsp[`GCR_L2RSP_WALK] !== walked) fail("response does not match the walk seen");
        got_ppn = rsp[`GCR_XRES_PPN];
        @(posedge clk);
        return;
      end
    end
  endtask

  // a walk started here returns another page of the same size, which the
  // fill finds already cached
  task automatic expect_lookup(int kind, logic [46:0] vpn, bit gmxr, bit hit, logic [43:0] ppn, int size,
                               string what);
    bit walked;
    logic [43:0] got;
    lookup(kind, vpn, gmxr, 44'hbad00 << (9 * size), size, walked, got);
    if (walked == hit) fail($sformatf("%s: %s, expected %s", what, walked ? "walked" : "hit", hit ? "a hit" : "a walk"));
    if (hit && got !== ppn) fail($sformatf("%s: ppn %011h, expected %011h", what, got, ppn));
  endtask

  task automatic fill(int kind, logic [46:0] vpn, bit gmxr, logic [43:0] ppn, int size);
    bit walked;
    logic [43:0] got;
    lookup(kind, vpn, gmxr, ppn, size, walked, got);
    if (!walked) fail("fill lookup hit");
  endtask

  initial begin
    errors = 0;
    done = 0;
    rst = 1;
    s_req_valid = '0;
    s_req = '0;
    m_walk_ready = '1;
    s_wres_valid = '0;
    s_wres = '0;
    wait (start);
    if (only_case >= 0 && only_case != CASE_ID) begin
      done = 1;
    end else begin
      repeat (4) @(posedge clk);
      rst <= 0;
      repeat (2) @(posedge clk);
      for (int size = 0; size < 2; size++) begin
        logic [46:0] base = size ? 47'h0004_0000 : 47'h0000_1235;
        // VS filled with gmxr: only gmxr lookups hit, and the newest fill, made without gmxr,
        // replaces it and serves both
        test_name = $sformatf("VS with gmxr, size %0d", size);
        fill(KIND_VS, base, 1, 44'h7000 << (9 * size), size);
        expect_lookup(KIND_VS, base, 1, 1, 44'h7000 << (9 * size), size, "lookup with gmxr");
        if (size) expect_lookup(KIND_VS, base + 47'h33, 1, 1, 44'h7000 << 9, size, "superpage lookup with gmxr");
        expect_lookup(KIND_VS, base, 0, 0, 0, size, "lookup without gmxr");
        expect_lookup(KIND_VS, base, 0, 1, 44'hbad00 << (9 * size), size, "lookup without gmxr after its own walk");
        expect_lookup(KIND_VS, base, 1, 1, 44'hbad00 << (9 * size), size, "lookup with gmxr after the newer fill");
        if (size) expect_lookup(KIND_VS, base + 47'h33, 0, 1, 44'hbad00 << 9, size, "superpage lookup without gmxr");
        // VS filled without gmxr serves both
        test_name = $sformatf("VS without gmxr, size %0d", size);
        fill(KIND_VS, base + 47'h0400, 0, 44'h7100 << (9 * size), size);
        expect_lookup(KIND_VS, base + 47'h0400, 1, 1, 44'h7100 << (9 * size), size, "lookup with gmxr");
        expect_lookup(KIND_VS, base + 47'h0400, 0, 1, 44'h7100 << (9 * size), size, "lookup without gmxr");
        // G filled with gmxr
        test_name = $sformatf("G with gmxr, size %0d", size);
        fill(KIND_G, base + 47'h0800, 1, 44'h7200 << (9 * size), size);
        expect_lookup(KIND_G, base + 47'h0800, 1, 1, 44'h7200 << (9 * size), size, "lookup with gmxr");
        expect_lookup(KIND_G, base + 47'h0800, 0, 0, 0, size, "lookup without gmxr");
        expect_lookup(KIND_G, base + 47'h0800, 1, 1, 44'hbad00 << (9 * size), size, "lookup with gmxr after the newer fill");
        // S never records the bit
        test_name = $sformatf("S with gmxr, size %0d", size);
        fill(KIND_S, base + 47'h0c00, 1, 44'h7300 << (9 * size), size);
        expect_lookup(KIND_S, base + 47'h0c00, 0, 1, 44'h7300 << (9 * size), size, "lookup without gmxr");
        expect_lookup(KIND_S, base + 47'h0c00, 1, 1, 44'h7300 << (9 * size), size, "lookup with gmxr");
      end
      $display("l2 gmxr case: %0d errors", errors);
      done = 1;
    end
  end

endmodule
