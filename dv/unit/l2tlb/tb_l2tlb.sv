`include "gcr_defs.vh"

module tb_l2tlb #(
    parameter int NCORES     = 8,
    parameter int L2_ENTRIES = 2048,
    parameter int L2_WAYS    = 8,
    parameter int NWALKERS   = 6,
    parameter int NDOMAINS   = 16,
    parameter int SP_ENTRIES = 128
);

  localparam int BANKS = `GCR_NBANKS;
  localparam int SETS = L2_ENTRIES / L2_WAYS / BANKS;
  localparam int WAITERS = 4 * NCORES;
  localparam int MISS_ENTRIES = `GCR_MISS_ENTRIES;
  localparam int REQ_W = `GCR_L2REQ_W;
  localparam int RSP_W = `GCR_L2RSP_W;
  localparam int WREQ_W = `GCR_WREQ_W;
  localparam int WRES_W = `GCR_WRES_W;
  localparam int XRES_W = `GCR_XRES_W;
  localparam int CTX_W = `GCR_CTX_W;
  localparam int E_W = `GCR_L2E_W;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int NEVER = 32'h7fffffff;
  localparam int SET_W = $clog2(SETS);
  localparam int F_W = `GCR_FENCE_W;
  // fence slots, core * `GCR_FENCE_SLOTS + k
  localparam int NSLOTS = NCORES * `GCR_FENCE_SLOTS;

  localparam int KIND_S = 0;
  localparam int KIND_VS = 1;
  localparam int KIND_G = 2;

  // page sizes in the shared encoding
  localparam int SIZE_4K = 0;
  localparam int SIZE_64K = 1;
  localparam int SIZE_2M = 2;
  localparam int SIZE_1G = 3;
  localparam int SIZE_512G = 4;
  localparam int SIZE_256T = 5;
  localparam int VPN_W = `GCR_VPN_W;

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [XRES_W-1:0] xres_t;
  typedef logic [REQ_W-1:0] req_t;
  typedef logic [RSP_W-1:0] rsp_t;
  typedef logic [E_W-1:0] entry_t;

  // clock, reset and the unit's ports
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [BANKS-1:0] s_req_valid;
  logic [BANKS-1:0] s_req_ready;
  logic [BANKS*REQ_W-1:0] s_req;
  logic [BANKS-1:0] m_out_valid;
  logic [BANKS*RSP_W-1:0] m_out_rsp;
  logic [BANKS*WAITERS-1:0] m_out_waiters;
  logic [BANKS*WAITERS-1:0] m_out_taken;
  logic [BANKS-1:0] m_wake_valid;
  logic [BANKS*`GCR_DOM_W-1:0] m_wake_domain;
  logic [NWALKERS-1:0] m_walk_valid;
  logic [NWALKERS-1:0] m_walk_ready;
  logic [NWALKERS*WREQ_W-1:0] m_walk_req;
  logic [NWALKERS-1:0] s_wres_valid;
  logic [NWALKERS-1:0] s_wres_ready;
  logic [NWALKERS*WRES_W-1:0] s_wres;
  logic [NDOMAINS-1:0] key_valid;
  logic [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen;
  logic [NDOMAINS*L2_WAYS-1:0] way_mask;
  logic flush_domain_valid;
  logic [NDOMAINS-1:0] flush_domains;
  logic flush_fence_valid;
  logic [F_W-1:0] flush_fence;
  logic [BANKS-1:0] mop_valid;
  logic [BANKS-1:0] mop_ready;
  logic [BANKS*SET_W-1:0] mop_set;
  logic [BANKS*NSLOTS-1:0] mop_slots;
  logic [BANKS*NSLOTS-1:0] mop_busy;
  logic [BANKS-1:0] mop_starve;
  logic [NSLOTS*F_W-1:0] fence_filters;
  logic [NSLOTS-1:0] fence_active;
  logic lookup_block;
  logic [BANKS-1:0] stat_lookup;
  logic [BANKS-1:0] stat_hit;
  logic [BANKS-1:0] stat_retry;
  logic [BANKS*`GCR_DOM_W-1:0] stat_domain;
  logic [BANKS-1:0] stat_drop;
  logic [BANKS*`GCR_DOM_W-1:0] stat_drop_domain;

  gcr_l2tlb #(
      .NCORES    (NCORES),
      .L2_ENTRIES(L2_ENTRIES),
      .L2_WAYS   (L2_WAYS),
      .NWALKERS  (NWALKERS),
      .NDOMAINS  (NDOMAINS),
      .SP_ENTRIES(SP_ENTRIES)
  ) dut (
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
      .key_valid         (key_valid),
      .key_gen           (key_gen),
      .way_mask          (way_mask),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence),
      .mop_valid         (mop_valid),
      .mop_ready         (mop_ready),
      .mop_set           (mop_set),
      .mop_slots         (mop_slots),
      .mop_busy          (mop_busy),
      .mop_starve        (mop_starve),
      .fence_filters     (fence_filters),
      .fence_active      (fence_active),
      .lookup_block      (lookup_block),
      .stat_lookup       (stat_lookup),
      .stat_hit          (stat_hit),
      .stat_retry        (stat_retry),
      .stat_domain       (stat_domain),
      .stat_drop         (stat_drop),
      .stat_drop_domain  (stat_drop_domain)
  );

  // write decisions inside the banks, to check the victims that the plru picks
  logic [  BANKS-1:0] obs_set_write;
  logic [BANKS*4-1:0] obs_way;
  // and the miss entry that an allocation took, which the walk request and fill name later
  logic [BANKS*MISS_ENTRIES-1:0] obs_alloc;
  // and which entries were still queued when a fence detached them, whose walk request then
  // asks for a detached walk
  logic [BANKS*MISS_ENTRIES-1:0] obs_queued;
  for (genvar gb = 0; gb < BANKS; gb++) begin : g_obs
    assign obs_set_write[gb] = dut.g_bank[gb].u_bank.set_write;
    assign obs_way[gb*4+:4]  = 4'(dut.g_bank[gb].u_bank.s3_way_reg);
    assign obs_alloc[gb*MISS_ENTRIES+:MISS_ENTRIES] = dut.g_bank[gb].u_bank.u_mt.alloc_hot;
    assign obs_queued[gb*MISS_ENTRIES+:MISS_ENTRIES] = dut.g_bank[gb].u_bank.mt_queued;
  end

  // bookkeeping

  int cyc = 0;
  int errors = 0;
  int seed = 1;
  logic [63:0] rng_state;

  int n_lookup, n_hit, n_sp_hit, n_join, n_alloc, n_retry, n_fill, n_set_write, n_sp_write;
  int n_dup, n_no_way, n_stale, n_unkeyed, n_fault, n_killed, n_wake, n_lapse, n_walk;
  int n_resv, n_resv_taken, n_spare, n_resv_retried;
  int n_forced_join, n_flush, n_rekey, n_delivered, n_reset;
  int n_mop, n_mop_clear, n_fence_clear, n_sp_fence_clear, n_fill_fenced, n_hit_lost;
  int n_sp_killed;
  int n_napot_fill, n_napot_hit, n_napot_mop_clear;
  int n_napot_clear[3];
  int n_private, n_private_alloc, n_uretry, n_unused, n_in_place, n_in_place_napot;
  int n_sp_replace[3];
  // detach: entries, lookups in the pipeline, detached walk results, re-sends, answers
  int n_detach_entry, n_detach_queued, n_detach_s1, n_detach_pipe, n_detach_s3, n_detach_wres;
  int n_detach_resend, n_detach_fill, n_detach_rsp, n_detach_alloc, n_detach_input;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
  endfunction

  function automatic logic [63:0] mix64(input logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9e3779b97f4a7c15;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic int rnd(input int n);
    rng_state = mix64(rng_state);
    if (n <= 1) return 0;
    return int'(rng_state[31:0] % 32'(n));
  endfunction

  function automatic int dm(input int d);
    return d % NDOMAINS;
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction

  // page-number bits below a page size
  function automatic int shift_of(input int size);
    case (size)
      SIZE_4K: return 0;
      SIZE_64K: return 4;
      SIZE_2M: return 9;
      SIZE_1G: return 18;
      SIZE_512G: return 27;
      default: return 36;
    endcase
  endfunction

  function automatic logic [VPN_W-1:0] low_mask(input int size);
    return (VPN_W'(1) << shift_of(size)) - VPN_W'(1);
  endfunction

  // first-stage size as an l2 entry keeps it: 0 for the entry's own size, else 2M to 256T
  function automatic logic [`GCR_S1CODE_W-1:0] s1_code(input int s1size);
    return (s1size >= SIZE_2M) ? `GCR_S1CODE_W'(s1size - 1) : '0;
  endfunction

  function automatic int s1_decode(input logic [`GCR_S1CODE_W-1:0] code, input int own);
    return (code == '0) ? own : int'(code) + 1;
  endfunction

  // page tables and index

  typedef struct {
    int dom;
    int kind;
    int vmid;
    logic [VPN_W-1:0] base;
    int size;
  } region_t;

  region_t regions[$];
  logic [VPN_W-1:0] force_global[$];
  // pages whose leaf has D set by an update, and pages whose leaf has A clear at the first
  // stage or at the G stage
  logic [VPN_W-1:0] dirty_pages[$];
  logic [VPN_W-1:0] aclear_first[$];
  logic [VPN_W-1:0] aclear_gstage[$];
  int aclear_pct = 0;
  int fault_pct = 0;
  int set_span = SETS;

  function automatic int field_kind(ctx_t c);
    return int'(c[`GCR_CTX_KIND]);
  endfunction

  function automatic int field_dom(ctx_t c);
    return int'(c[`GCR_CTX_DOM]);
  endfunction

  // bank and set of a page, a fixed hash of page, vmid, domain and key generation
  function automatic void index_of(input logic [VPN_W-1:0] vpn, input int kind, input int vmid,
                                   input int dom, input int gen, output int bank, output int set);
    logic [63:0] h;
    int vmid_idx;
    vmid_idx = (kind == KIND_S) ? 0 : vmid;
    h = mix64(64'(vpn) ^ (64'(vmid_idx) << 47) ^ (64'(dom) << 52) ^ (64'(gen) << 58));
    bank = int'(h[1:0]);
    set = int'(h[10:2]) & (set_span - 1);
  endfunction

  function automatic ctx_t make_ctx(input logic [VPN_W-1:0] vpn, input int kind, input int asid,
                                    input int vmid, input int dom, input bit gmxr);
    ctx_t c;
    c = '0;
    c[`GCR_CTX_VPN] = vpn;
    c[`GCR_CTX_KIND] = 2'(kind);
    c[`GCR_CTX_ASID] = 16'(asid);
    c[`GCR_CTX_VMID] = 14'(vmid);
    c[`GCR_CTX_DOM] = 4'(dom);
    c[`GCR_CTX_GMXR] = gmxr;
    c[`GCR_CTX_S1MODE] = (kind == KIND_G) ? `GCR_MODE_BARE : `GCR_MODE_SV39;
    c[`GCR_CTX_S1PPN] = 44'(mix64(64'(dom * 977 + asid)));
    c[`GCR_CTX_GMODE] = (kind == KIND_S) ? `GCR_MODE_BARE : `GCR_MODE_SV48;
    c[`GCR_CTX_GPPN] = 44'(mix64(64'(dom * 131 + vmid + 7)));
    return c;
  endfunction

  // The walk result of a context: a pure function of page, kind, domain,
  // vmid (not for kind S) and asid (not for global pages), so that every
  // walk and every cached copy of one page agree.
  function automatic xres_t page_table(input ctx_t c);
    xres_t r;
    logic [VPN_W-1:0] vpn;
    int kind, dom, asid, vmid, size, s1size;
    bit region, glob;
    logic [63:0] g, h;
    logic [6:0] s1perm;
    logic [5:0] gperm;
    vpn = c[`GCR_CTX_VPN];
    kind = field_kind(c);
    dom = field_dom(c);
    asid = int'(c[`GCR_CTX_ASID]);
    vmid = (kind == KIND_S) ? 0 : int'(c[`GCR_CTX_VMID]);
    size = 0;
    region = 1'b0;
    foreach (regions[i]) begin
      if (regions[i].dom == dom && regions[i].kind == kind && regions[i].vmid == vmid &&
          (vpn >> shift_of(regions[i].size)) == (regions[i].base >> shift_of(regions[i].size))) begin
        size   = regions[i].size;
        region = 1'b1;
      end
    end
    g = mix64(64'(vpn >> shift_of(size)) ^ (64'(dom) << 40) ^ (64'(kind) << 44) ^ (64'(vmid) << 46) ^
              64'h1234_5678);
    glob = (kind != KIND_G) && (region || g[3:0] == 4'd0);
    foreach (force_global[i]) if (force_global[i] == vpn) glob = 1'b1;
    h = mix64(g ^ ((glob || kind == KIND_G) ? 64'd0 : (64'(asid) << 20)) ^ 64'hfeed);
    r = '0;
    r[`GCR_XRES_STATUS] = `GCR_ST_OK;
    if (!region && fault_pct > 0 && int'(h[15:8]) % 100 < fault_pct) begin
      case (int'(h[17:16]) % 3)
        0: r[`GCR_XRES_STATUS] = `GCR_ST_PF;
        1: r[`GCR_XRES_STATUS] = (kind == KIND_S) ? `GCR_ST_PF : `GCR_ST_GPF;
        default: r[`GCR_XRES_STATUS] = `GCR_ST_AF;
      endcase
    end
    // a 64 KiB page takes ppn bits 3:0 from the page walked
    r[`GCR_XRES_PPN] = h[63:20] & ~44'(low_mask(size));
    if (size == SIZE_64K) r[`GCR_XRES_PPN] = r[`GCR_XRES_PPN] | 44'(vpn[3:0]);
    r[`GCR_XRES_SIZE] = 3'(size);
    // a vs translation may sit under a larger first-stage leaf (fractured)
    s1size = size;
    if (kind == KIND_VS && h[18]) begin
      if (size <= SIZE_64K) s1size = SIZE_2M;
      else if (size == SIZE_2M) s1size = SIZE_1G;
    end
    r[`GCR_XRES_S1SIZE] = 3'(s1size);
    s1perm = {h[30], 1'b1, glob, h[31], h[32], h[33], 1'b1};
    gperm = {h[34], 1'b1, 1'b1, h[35], h[36], 1'b1};
    foreach (dirty_pages[i]) begin
      if (vpn_same(dirty_pages[i], vpn, size)) begin
        s1perm[`GCR_S1_D] = 1'b1;
        gperm[`GCR_GS_D]  = 1'b1;
      end
    end
    foreach (aclear_first[i]) if (vpn_same(aclear_first[i], vpn, size)) s1perm[`GCR_S1_A] = 1'b0;
    foreach (aclear_gstage[i]) if (vpn_same(aclear_gstage[i], vpn, size)) gperm[`GCR_GS_A] = 1'b0;
    if (aclear_pct > 0 && int'(h[55:48]) % 100 < aclear_pct) begin
      if (kind == KIND_S || (kind == KIND_VS && h[56])) s1perm[`GCR_S1_A] = 1'b0;
      else gperm[`GCR_GS_A] = 1'b0;
    end
    r[`GCR_XRES_S1PERM] = (kind == KIND_G) ? 7'd0 : s1perm;
    r[`GCR_XRES_GPERM] = (kind == KIND_S) ? 6'd0 : gperm;
    r[`GCR_XRES_GPAGE] = (kind == KIND_S) ? VPN_W'(0) : VPN_W'(h ^ (h >> 17));
    r[`GCR_XRES_IMPL] = (r[`GCR_XRES_STATUS] == `GCR_ST_GPF) && h[40];
    r[`GCR_XRES_S1VALID] = (kind != KIND_G);
    return r;
  endfunction

  // requesters (mshrs)

  localparam int M_IDLE = 0;
  localparam int M_PEND = 1;
  localparam int M_INREG = 2;
  localparam int M_FLIGHT = 3;
  localparam int M_RETRY = 4;

  int ms_state[WAITERS];
  bit inreg_v[BANKS];
  // a fence met the request waiting in the input register, which then issues detached
  bit inreg_detach[BANKS];
  int inreg_src[BANKS];
  req_t ms_req[WAITERS];
  int ms_bank[WAITERS];
  bit ms_wake[WAITERS];
  int ms_hold[WAITERS];
  int ms_next[WAITERS];
  int ms_order[WAITERS];
  int ms_accept[WAITERS];
  int ms_sent[WAITERS];
  int ms_head[WAITERS];
  rsp_t ms_rsp[WAITERS];
  int ms_retries[WAITERS];
  int order_count = 0;

  // key state seen by new requests
  int tb_key_gen[16];

  function automatic req_t make_req(input ctx_t c, input bit forced, input bit ct, input int src,
                                    input logic [`GCR_PACC_W-1:0] pacc, output int bank);
    req_t r;
    int   set;
    int   gen;
    gen = tb_key_gen[field_dom(c)];
    index_of(c[`GCR_CTX_VPN], field_kind(c), int'(c[`GCR_CTX_VMID]), field_dom(c), gen, bank, set);
    r = '0;
    r[`GCR_L2REQ_CTX] = c;
    r[`GCR_L2REQ_SET] = 9'(set);
    r[`GCR_L2REQ_BANK] = 2'(bank);
    r[`GCR_L2REQ_KEYGEN] = 2'(gen);
    r[`GCR_L2REQ_FORCED] = forced;
    r[`GCR_L2REQ_CT] = ct;
    r[`GCR_L2REQ_SRC] = 6'(src);
    r[`GCR_L2REQ_PACC] = pacc;
    return r;
  endfunction

  function automatic bit req_private(input req_t r);
    logic [`GCR_PACC_W-1:0] p;
    p = r[`GCR_L2REQ_PACC];
    return p[`GCR_PACC_PRIVATE];
  endfunction

  function automatic bit walk_private(input logic [WREQ_W-1:0] r);
    logic [`GCR_PACC_W-1:0] p;
    p = r[`GCR_WREQ_PACC];
    return p[`GCR_PACC_PRIVATE];
  endfunction

  // the access fields of a request, with the private flag that a forced walk always has
  function automatic logic [`GCR_PACC_W-1:0] make_pacc(input bit private_walk);
    logic [`GCR_PACC_W-1:0] p;
    p = `GCR_PACC_W'(rnd(256));
    p[`GCR_PACC_PRIVATE] = private_walk;
    return p;
  endfunction

  function automatic void send(input int src, input ctx_t c, input bit forced, input bit ct);
    send_private(src, c, forced, ct, forced);
  endfunction

  bit resend_next = 1'b0;
  int resend_pct = 0;

  function automatic void send_resend(input int src, input ctx_t c);
    resend_next = 1'b1;
    send_private(src, c, 1'b1, 1'b0, 1'b1);
  endfunction

  function automatic void send_private(input int src, input ctx_t c, input bit forced, input bit ct,
                                       input bit private_walk);
    int bank;
    logic [`GCR_PACC_W-1:0] pacc;
    if (ms_state[src] != M_IDLE) fail($sformatf("test sends from busy source %0d", src));
    // a detached mshr re-sends as a forced private walk that is marked detached
    pacc = make_pacc(private_walk || forced || resend_next);
    pacc[`GCR_PACC_DETACH] = resend_next;
    ms_req[src] = make_req(c, forced || resend_next, ct, src, pacc, bank);
    resend_next = 1'b0;
    ms_bank[src] = bank;
    ms_state[src] = M_PEND;
    ms_wake[src] = 1'b0;
    ms_order[src] = order_count++;
    ms_sent[src] = cyc;
    ms_accept[src] = -1;
    ms_head[src] = -1;
    ms_retries[src] = 0;
  endfunction

  // walkers

  localparam int W_IDLE = 0;
  localparam int W_BUSY = 1;
  localparam int W_DONE = 2;
  localparam int W_REST = 3;

  int wk_state[NWALKERS];
  logic [WREQ_W-1:0] wk_req[NWALKERS];
  int wk_due[NWALKERS];
  int wk_start[NWALKERS];
  bit hold_walks = 1'b0;
  // a private walk may give up its update and answer with a retry
  bit wk_retry[NWALKERS];
  // a walk that a fence met returns a detached result, and some are marked at random
  bit wk_detach[NWALKERS];
  int wres_detach_pct = 0;
  int uretry_pct = 0;
  int walk_min = 1;
  int walk_max = 20;
  int rest_max = 3;

  // release the oldest held walk of a bank, or of any bank for -1
  function automatic bit release_walk(input int bank);
    int pick;
    pick = -1;
    for (int w = 0; w < NWALKERS; w++) begin
      if (wk_state[w] == W_BUSY && wk_due[w] == NEVER &&
          (bank < 0 || int'(wk_req[w][`GCR_WREQ_BANK]) == bank)) begin
        if (pick < 0 || wk_start[w] < wk_start[pick]) pick = w;
      end
    end
    if (pick >= 0) wk_due[pick] = cyc;
    return pick >= 0;
  endfunction

  // reference model

  typedef struct packed {
    logic v;
    logic n;
    logic [1:0] kind;
    logic [3:0] dom;
    entry_t e;
  } way_t;

  typedef struct packed {
    logic [1:0] kind;
    logic [3:0] dom;
    logic [2:0] size;
    entry_t e;
  } sp_t;

  typedef struct {
    ctx_t ctx;
    logic [1:0] keygen;
    int set;
    bit ct;
    bit ct_any;
    logic [63:0] waiters;
    logic [`GCR_PACC_W-1:0] pacc;
    int slot;
    int dut;
    bit detached;
  } mte_t;

  typedef struct {
    int dom;
    int src;
    bit pass;
  } resv_t;

  typedef struct {
    bit fill;
    req_t req;
    ctx_t ctx;
    int entry;
    xres_t xres;
    int accept;
    bit sp_hit;
    sp_t sp_ent;
    bit set_hit;
    way_t set_ent;
    bit dup;
    logic [15:0] dup_ways;
    logic [15:0] mask;
    logic [15:0] inv_cands;
    logic [15:0] own_cands;
    bit killed;
    bit maint;
    int mset;
    logic [NSLOTS-1:0] slots;
    logic [15:0] clear;
    int set_way;
    int set_idx;
    int epoch;
    bit detach;
  } op_t;

  typedef struct {
    rsp_t rsp;
    logic [63:0] waiters;
  } oqe_t;

  way_t sa[BANKS][SETS][L2_WAYS];
  sp_t spm[$];

  // superpage write sent in s3, and the one the array writes in this cycle
  bit sp_next_valid;
  sp_t sp_next;
  bit sp_pend_valid;
  sp_t sp_pend;
  mte_t mt[BANKS][$];
  int mt_free[BANKS];
  resv_t resv[BANKS][$];
  logic [15:0] record[BANKS];
  bit rec_src[BANKS][WAITERS];
  int rec_dom[BANKS][WAITERS];
  int last_src[BANKS][16];
  bit answered_prev[BANKS];
  int answered_src_prev[BANKS];
  int rr_start[BANKS];
  bit wake_exp[BANKS];
  int wake_exp_dom[BANKS];
  op_t pipe[BANKS][$];

  // fence broadcasts since reset, the epoch that a fill carries from its s1 cycle
  int tb_epoch = 0;
  oqe_t oq[BANKS][$];

  // victims picked by the plru, for the isolation test
  int victim_log_set[$];
  int victim_log_way[$];
  int victim_log_bank[$];

  function automatic bit global_of(entry_t e);
    logic [6:0] p;
    p = e[`GCR_L2E_S1PERM];
    return p[`GCR_S1_G];
  endfunction

  // a lookup's hit rule in the set array
  function automatic bit set_match(input ctx_t c, input way_t w);
    if (!w.v) return 1'b0;
    if (int'(w.kind) != field_kind(c) || int'(w.dom) != field_dom(c)) return 1'b0;
    if (w.e[`GCR_L2E_VPN] != c[`GCR_CTX_VPN]) return 1'b0;
    if (int'(w.kind) != KIND_S && w.e[`GCR_L2E_VMID] != c[`GCR_CTX_VMID]) return 1'b0;
    if (int'(w.kind) != KIND_G && !global_of(w.e) && w.e[`GCR_L2E_ASID] != c[`GCR_CTX_ASID])
      return 1'b0;
    // an entry filled under g-stage mxr serves only gmxr lookups
    if (w.e[`GCR_L2E_GMXR] && !c[`GCR_CTX_GMXR]) return 1'b0;
    return 1'b1;
  endfunction

  // a fill is a duplicate of any entry that one lookup would hit beside it
  function automatic bit fill_match(input ctx_t c, input bit new_global, input way_t w);
    if (!w.v) return 1'b0;
    if (int'(w.kind) != field_kind(c) || int'(w.dom) != field_dom(c)) return 1'b0;
    if (w.e[`GCR_L2E_VPN] != c[`GCR_CTX_VPN]) return 1'b0;
    if (int'(w.kind) != KIND_S && w.e[`GCR_L2E_VMID] != c[`GCR_CTX_VMID]) return 1'b0;
    if (int'(w.kind) != KIND_G && !global_of(
            w.e
        ) && !new_global && w.e[`GCR_L2E_ASID] != c[`GCR_CTX_ASID])
      return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit vpn_same(input logic [VPN_W-1:0] a, input logic [VPN_W-1:0] b, input int size);
    return (a >> shift_of(size)) == (b >> shift_of(size));
  endfunction

  // a set-array entry's own size: the walked page, or its 64 KiB page when marked
  function automatic int way_size(input way_t w);
    return w.n ? SIZE_64K : SIZE_4K;
  endfunction

  function automatic bit sp_match(input ctx_t c, input sp_t s);
    if (int'(s.kind) != field_kind(c) || int'(s.dom) != field_dom(c)) return 1'b0;
    if (!vpn_same(s.e[`GCR_L2E_VPN], c[`GCR_CTX_VPN], int'(s.size))) return 1'b0;
    if (int'(s.kind) != KIND_S && s.e[`GCR_L2E_VMID] != c[`GCR_CTX_VMID]) return 1'b0;
    if (int'(s.kind) != KIND_G && !global_of(s.e) && s.e[`GCR_L2E_ASID] != c[`GCR_CTX_ASID])
      return 1'b0;
    if (s.e[`GCR_L2E_GMXR] && !c[`GCR_CTX_GMXR]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit sp_dup(input sp_t a, input sp_t b);
    int larger;
    larger = (a.size > b.size) ? int'(a.size) : int'(b.size);
    if (a.kind != b.kind || a.dom != b.dom) return 1'b0;
    if (!vpn_same(a.e[`GCR_L2E_VPN], b.e[`GCR_L2E_VPN], larger)) return 1'b0;
    if (int'(a.kind) != KIND_S && a.e[`GCR_L2E_VMID] != b.e[`GCR_L2E_VMID]) return 1'b0;
    if (int'(a.kind) != KIND_G && !global_of(
            a.e
        ) && !global_of(
            b.e
        ) && a.e[`GCR_L2E_ASID] != b.e[`GCR_L2E_ASID])
      return 1'b0;
    return 1'b1;
  endfunction

  // the fence matching rules of the interface specification, on one entry
  function automatic bit fence_hit(input logic [F_W-1:0] f, input int kind, input logic [VPN_W-1:0] vpn,
                                   input int size, input int s1size, input int asid, input int vmid,
                                   input bit glob, input int dom);
    int ftype;
    bit asid_ok, vmid_eq;
    ftype = int'(f[`GCR_FENCE_TYPE]);
    if (f[`GCR_FENCE_DONLY] && dom != int'(f[`GCR_FENCE_DOM])) return 1'b0;
    asid_ok = !f[`GCR_FENCE_ASV] || (asid == int'(f[`GCR_FENCE_ASID]) && !glob);
    vmid_eq = (vmid == int'(f[`GCR_FENCE_VMID]));
    if (ftype == 0) begin
      return kind == KIND_S && asid_ok &&
          (!f[`GCR_FENCE_AV] || vpn_same(vpn, f[`GCR_FENCE_VPN], size));
    end else if (ftype == 1) begin
      return kind == KIND_VS && vmid_eq && asid_ok &&
          (!f[`GCR_FENCE_AV] || vpn_same(vpn, f[`GCR_FENCE_VPN], s1size));
    end
    return (kind == KIND_VS || kind == KIND_G) && (!f[`GCR_FENCE_VMV] || vmid_eq) &&
        (!f[`GCR_FENCE_AV] || kind == KIND_VS || vpn_same(vpn, f[`GCR_FENCE_VPN], size));
  endfunction

  function automatic bit fence_hit_way(input logic [F_W-1:0] f, input way_t w);
    return fence_hit(f, int'(w.kind), w.e[`GCR_L2E_VPN], way_size(w),
                     s1_decode(w.e[`GCR_L2E_S1SIZE], way_size(w)),
                     int'(w.e[`GCR_L2E_ASID]), int'(w.e[`GCR_L2E_VMID]), global_of(w.e),
                     int'(w.dom));
  endfunction

  function automatic bit fence_hit_sp(input logic [F_W-1:0] f, input sp_t e);
    return fence_hit(f, int'(e.kind), e.e[`GCR_L2E_VPN], int'(e.size),
                     s1_decode(e.e[`GCR_L2E_S1SIZE], int'(e.size)), int'(e.e[`GCR_L2E_ASID]),
                     int'(e.e[`GCR_L2E_VMID]), global_of(e.e), int'(e.dom));
  endfunction

  // The one-cycle clears of the set array table. A fence with an address also clears the
  // marked entries of the kind it stands for, whatever their ASID and VMID.
  function automatic bit fence_clears(input logic [F_W-1:0] f, input way_t w);
    int ftype, kind;
    bit fractured, hit, av;
    ftype = int'(f[`GCR_FENCE_TYPE]);
    kind = int'(w.kind);
    av = f[`GCR_FENCE_AV];
    fractured = (kind == KIND_VS) && s1_decode(w.e[`GCR_L2E_S1SIZE], way_size(w)) > way_size(w);
    if (f[`GCR_FENCE_DONLY] && int'(w.dom) != int'(f[`GCR_FENCE_DOM])) return 1'b0;
    hit = 1'b0;
    if (ftype == 0 && !av && !f[`GCR_FENCE_ASV]) hit = (kind == KIND_S);
    if (ftype == 0 && av) hit = (kind == KIND_S) && w.n;
    if (ftype == 1 && av) hit = (kind == KIND_VS) && (fractured || w.n);
    if (ftype >= 2 && av && f[`GCR_FENCE_VMV]) hit = (kind == KIND_VS) || (kind == KIND_G && w.n);
    if (ftype >= 2 && !f[`GCR_FENCE_VMV]) hit = (kind == KIND_VS || kind == KIND_G);
    return hit;
  endfunction

  // the kind whose marked entries an address fence of a type clears
  function automatic int napot_kind(input int ftype);
    return (ftype == 0) ? KIND_S : ((ftype == 1) ? KIND_VS : KIND_G);
  endfunction

  function automatic bit fill_fenced(input ctx_t c, input xres_t x);
    logic [6:0] p;
    p = x[`GCR_XRES_S1PERM];
    for (int k = 0; k < NSLOTS; k++) begin
      if (fence_active[k] && fence_hit(
              fence_filters[k*F_W+:F_W],
              field_kind(c),
              c[`GCR_CTX_VPN],
              int'(x[`GCR_XRES_SIZE]),
              int'(x[`GCR_XRES_S1SIZE]),
              int'(c[`GCR_CTX_ASID]),
              int'(c[`GCR_CTX_VMID]),
              p[`GCR_S1_G],
              field_dom(c)
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // one walk serves one whole context, modes and roots included
  function automatic bit walk_key_eq(input ctx_t a, input ctx_t b);
    return a == b;
  endfunction

  // the contexts a fence detaches: kind, ASID, VMID and domain, never the address
  function automatic bit fence_takes(input logic [F_W-1:0] f, input ctx_t c);
    int kind;
    bit asid_ok, vmid_eq;
    kind = field_kind(c);
    if (f[`GCR_FENCE_DONLY] && c[`GCR_CTX_DOM] != f[`GCR_FENCE_DOM]) return 1'b0;
    asid_ok = !f[`GCR_FENCE_ASV] || c[`GCR_CTX_ASID] == f[`GCR_FENCE_ASID];
    vmid_eq = c[`GCR_CTX_VMID] == f[`GCR_FENCE_VMID];
    case (int'(f[`GCR_FENCE_TYPE]))
      0: return kind == KIND_S && asid_ok;
      1: return kind == KIND_VS && vmid_eq && asid_ok;
      2: return (kind == KIND_VS || kind == KIND_G) && (!f[`GCR_FENCE_VMV] || vmid_eq);
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit pacc_detach(input req_t r);
    logic [`GCR_PACC_W-1:0] p;
    p = r[`GCR_L2REQ_PACC];
    return p[`GCR_PACC_DETACH];
  endfunction

  function automatic entry_t new_entry(input ctx_t c, input xres_t x);
    entry_t e;
    e = '0;
    e[`GCR_L2E_VPN] = c[`GCR_CTX_VPN];
    e[`GCR_L2E_ASID] = c[`GCR_CTX_ASID];
    e[`GCR_L2E_VMID] = c[`GCR_CTX_VMID];
    e[`GCR_L2E_PPN] = x[`GCR_XRES_PPN];
    e[`GCR_L2E_S1SIZE] = s1_code(int'(x[`GCR_XRES_S1SIZE]));
    e[`GCR_L2E_S1PERM] = x[`GCR_XRES_S1PERM];
    e[`GCR_L2E_GPERM] = x[`GCR_XRES_GPERM];
    e[`GCR_L2E_GMXR] = field_kind(c) != KIND_S && c[`GCR_CTX_GMXR];
    return e;
  endfunction

  function automatic xres_t hit_xres(input entry_t e, input int size, input int kind);
    xres_t x;
    x = '0;
    x[`GCR_XRES_STATUS] = `GCR_ST_OK;
    x[`GCR_XRES_PPN] = e[`GCR_L2E_PPN];
    x[`GCR_XRES_SIZE] = 3'(size);
    x[`GCR_XRES_S1SIZE] = 3'(s1_decode(e[`GCR_L2E_S1SIZE], size));
    x[`GCR_XRES_S1PERM] = e[`GCR_L2E_S1PERM];
    x[`GCR_XRES_GPERM] = e[`GCR_L2E_GPERM];
    x[`GCR_XRES_S1VALID] = (kind != KIND_G);
    return x;
  endfunction

  function automatic logic [15:0] mask_of(input int dom);
    logic [15:0] m;
    m = '0;
    for (int w = 0; w < L2_WAYS; w++) m[w] = way_mask[dom*L2_WAYS+w];
    return m;
  endfunction

  function automatic bit flushed_now(input int dom);
    return flush_domain_valid && dom < NDOMAINS && flush_domains[dom];
  endfunction

  function automatic int lowest(input logic [15:0] v);
    for (int i = 0; i < 16; i++) if (v[i]) return i;
    return -1;
  endfunction

  function automatic int find_bound(input int b, input int entry);
    for (int i = 0; i < mt[b].size(); i++) if (mt[b][i].dut == entry) return i;
    return -1;
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < BANKS; b++) begin
      inreg_detach[b] = 1'b0;
      for (int s = 0; s < SETS; s++) for (int w = 0; w < L2_WAYS; w++) sa[b][s][w] = '0;
      mt[b].delete();
      mt_free[b] = MISS_ENTRIES;
      resv[b].delete();
      record[b]   = '0;
      rr_start[b] = 0;
      for (int s = 0; s < WAITERS; s++) rec_src[b][s] = 1'b0;
      for (int d = 0; d < 16; d++) last_src[b][d] = 63;
      answered_prev[b] = 1'b0;
      wake_exp[b] = 1'b0;
      pipe[b].delete();
      oq[b].delete();
    end
    spm.delete();
    sp_next_valid = 1'b0;
    sp_pend_valid = 1'b0;
  endfunction

  // responses to the requesters
  function automatic void deliver(input int src, input int b, input rsp_t rsp);
    xres_t x, want;
    ctx_t c;
    n_delivered++;
    if (ms_state[src] != M_FLIGHT || ms_bank[src] != b) begin
      fail($sformatf("response for source %0d from bank %0d, which it did not ask", src, b));
      return;
    end
    ms_rsp[src] = rsp;
    if (rsp[`GCR_L2RSP_DETACH]) n_detach_rsp++;
    if (rsp[`GCR_L2RSP_RETRY]) begin
      ms_retries[src]++;
      if (ms_wake[src] && cyc >= ms_hold[src]) begin
        ms_state[src] = M_PEND;
        ms_wake[src]  = 1'b0;
        ms_order[src] = order_count++;
      end else begin
        ms_state[src] = M_RETRY;
      end
      return;
    end
    c = ms_req[src][`GCR_L2REQ_CTX];
    x = rsp[`GCR_L2RSP_XRES];
    want = page_table(c);
    if (rsp[`GCR_L2RSP_WALK]) begin
      // a retry of an update comes only from a private walk, which serves its own request
      if (x[`GCR_XRES_URETRY]) begin
        if (!req_private(ms_req[src]))
          fail($sformatf("source %0d got the update retry of another request's walk", src));
        want[`GCR_XRES_URETRY] = 1'b1;
      end
      if (x != want) fail($sformatf("source %0d walk response %h, page table %h", src, x, want));
    end else begin
      if (ms_req[src][`GCR_L2REQ_FORCED]) fail($sformatf("forced walk of source %0d hit", src));
      want[`GCR_XRES_GPAGE] = '0;
      want[`GCR_XRES_IMPL]  = 1'b0;
      if (x != want) fail($sformatf("source %0d hit %h, page table %h", src, x, want));
    end
    ms_state[src] = M_IDLE;
    ms_next[src]  = cyc + 1 + rnd(4);
  endfunction

  function automatic void wake_sources(input int b, input int dom);
    for (int s = 0; s < WAITERS; s++) begin
      if (ms_bank[s] == b && field_dom(ms_req[s][`GCR_L2REQ_CTX]) == dom) begin
        if (ms_state[s] == M_RETRY && cyc >= ms_hold[s]) begin
          ms_state[s] = M_PEND;
          ms_wake[s]  = 1'b0;
          ms_order[s] = order_count++;
        end else if (ms_state[s] != M_IDLE) begin
          ms_wake[s] = 1'b1;
        end
      end
    end
  endfunction

  // one cycle of the model, from the values sampled at the clock edge
  function automatic void model_step();
    int c;
    bit fill_ok[BANKS];
    bit want_fill;
    int fills_taken;
    int sp_writes;
    int written_set[BANKS];
    int written_way[BANKS];
    bit sp_add;
    c = cyc;
    sp_add = 1'b0;
    for (int b = 0; b < BANKS; b++) written_set[b] = -1;

    // output heads and wake-ups
    for (int b = 0; b < BANKS; b++) begin
      rsp_t rsp;
      logic [63:0] wt;
      rsp = m_out_rsp[b*RSP_W+:RSP_W];
      wt  = 64'(m_out_waiters[b*WAITERS+:WAITERS]);
      if (oq[b].size() == 0) begin
        if (m_out_valid[b]) fail($sformatf("bank %0d head valid, model queue empty", b));
      end else if (!m_out_valid[b] || rsp != oq[b][0].rsp || wt != oq[b][0].waiters) begin
        fail($sformatf(
             "bank %0d head %0b %h %h, model %h %h",
             b,
             m_out_valid[b],
             rsp,
             wt,
             oq[b][0].rsp,
             oq[b][0].waiters
             ));
      end
      if (m_out_valid[b]) begin
        for (int s = 0; s < WAITERS; s++) if (wt[s] && ms_head[s] < 0) ms_head[s] = c;
      end
      if (m_wake_valid[b] != wake_exp[b] ||
          (wake_exp[b] && int'(m_wake_domain[b*4+:4]) != wake_exp_dom[b])) begin
        fail($sformatf(
             "bank %0d wake %0b domain %0d, model %0b domain %0d",
             b,
             m_wake_valid[b],
             m_wake_domain[b*4+:4],
             wake_exp[b],
             wake_exp_dom[b]
             ));
      end
      wake_exp[b] = 1'b0;
    end

    // issue rule: room for one output entry over the queue and the ops ahead,
    // and a fill keeps the bank to itself until its write
    for (int b = 0; b < BANKS; b++) begin
      int ahead;
      bit fill_ahead;
      bit fill_now;
      ahead = 0;
      fill_ahead = 1'b0;
      for (int i = 0; i < pipe[b].size(); i++) begin
        ahead++;
        if (pipe[b][i].fill) fill_ahead = 1'b1;
      end
      fill_ok[b] = (oq[b].size() + ahead < 4) && !fill_ahead;
      if (mop_ready[b] != fill_ok[b])
        fail($sformatf("bank %0d op ready %0b, model %0b", b, mop_ready[b], fill_ok[b]));
      fill_ok[b] = fill_ok[b] && !mop_valid[b];
      fill_now   = 1'b0;
      for (int w = 0; w < NWALKERS; w++) begin
        logic [WRES_W-1:0] r;
        r = s_wres[w*WRES_W+:WRES_W];
        if (s_wres_valid[w] && s_wres_ready[w] && int'(r[`GCR_WRES_BANK]) == b) fill_now = 1'b1;
      end
      if (s_req_ready[b] != (fill_ok[b] && !fill_now && !lookup_block))
        fail($sformatf(
             "bank %0d ready %0b, model %0b", b, s_req_ready[b], fill_ok[b] && !fill_now &&
             !lookup_block));
    end

    // walk results entering s1
    want_fill   = 1'b0;
    fills_taken = 0;
    for (int w = 0; w < NWALKERS; w++) begin
      logic [WRES_W-1:0] r;
      int b, e, k;
      op_t op;
      r = s_wres[w*WRES_W+:WRES_W];
      b = int'(r[`GCR_WRES_BANK]);
      e = int'(r[`GCR_WRES_ENTRY]);
      if (s_wres_valid[w] && fill_ok[b]) want_fill = 1'b1;
      if (s_wres_valid[w] && s_wres_ready[w]) begin
        fills_taken++;
        if (!fill_ok[b]) fail($sformatf("fill taken into bank %0d, which had no room", b));
        k = find_bound(b, e);
        if (k < 0) begin
          fail($sformatf("fill for bank %0d entry %0d, which has no walk", b, e));
        end else begin
          op = '{default: '0};
          op.fill = 1'b1;
          op.entry = e;
          op.ctx = mt[b][k].ctx;
          op.xres = r[`GCR_WRES_XRES];
          op.detach = r[`GCR_WRES_DETACH];
          op.accept = c;
          op.epoch = tb_epoch;
          pipe[b].push_back(op);
        end
        wk_state[w] = (rest_max > 0 && chance(50)) ? W_REST : W_IDLE;
        wk_due[w]   = c + 1 + rnd(rest_max + 1);
      end
    end
    if (want_fill && fills_taken == 0) fail("no fill taken while a bank could take one");
    if (fills_taken > 1) fail("more than one fill taken in a cycle");

    // lookups entering s1
    for (int b = 0; b < BANKS; b++) begin
      if (s_req_valid[b] && s_req_ready[b]) begin
        op_t  op;
        req_t r;
        int   src;
        r = s_req[b*REQ_W+:REQ_W];
        op = '{default: '0};
        op.req = r;
        op.ctx = r[`GCR_L2REQ_CTX];
        op.detach = pacc_detach(r) || inreg_detach[b];
        op.accept = c;
        inreg_detach[b] = 1'b0;
        pipe[b].push_back(op);
        n_lookup++;
        src = int'(r[`GCR_L2REQ_SRC]);
        ms_state[src] = M_FLIGHT;
        ms_accept[src] = c;
        ms_head[src] = -1;
        inreg_v[b] = 1'b0;
      end
    end

    // maintenance ops entering s1
    for (int b = 0; b < BANKS; b++) begin
      if (mop_valid[b] && mop_ready[b]) begin
        op_t op;
        op = '{default: '0};
        op.maint = 1'b1;
        op.mset = int'(mop_set[b*SET_W+:SET_W]);
        op.slots = mop_slots[b*NSLOTS+:NSLOTS];
        op.accept = c;
        pipe[b].push_back(op);
        mp_valid[b] = 1'b0;
        n_mop++;
      end
    end

    // s1: superpage compare, against entries not flushed in this cycle
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < pipe[b].size(); i++) begin
        if (pipe[b][i].accept == c) begin
          if (pipe[b][i].maint) begin
          end else if (pipe[b][i].fill) begin
            pipe[b][i].killed = flushed_now(field_dom(pipe[b][i].ctx));
          end else begin
            foreach (spm[j]) begin
              if (!flushed_now(int'(spm[j].dom)) &&
                  !(flush_fence_valid && fence_hit_sp(flush_fence, spm[j])) &&
                  sp_match(pipe[b][i].ctx, spm[j])) begin
                if (pipe[b][i].sp_hit) fail("superpage array holds two entries for one lookup");
                pipe[b][i].sp_hit = 1'b1;
                pipe[b][i].sp_ent = spm[j];
              end
            end
          end
        end
      end
    end

    // s2: set compare, duplicate and victim, and the filters of a maintenance op
    for (int b = 0; b < BANKS; b++) begin
      logic [NSLOTS-1:0] busy;
      busy = '0;
      for (int i = 0; i < pipe[b].size(); i++) begin
        if (pipe[b][i].accept == c - 1) begin
          ctx_t cx;
          int set, dom;
          bit ng;
          logic [6:0] p;
          cx  = pipe[b][i].ctx;
          dom = field_dom(cx);
          if (pipe[b][i].maint) begin
            busy = pipe[b][i].slots;
            for (int w = 0; w < L2_WAYS; w++) begin
              for (int k = 0; k < NSLOTS; k++) begin
                if (sa[b][pipe[b][i].mset][w].v && pipe[b][i].slots[k] &&
                    fence_hit_way(fence_filters[k*F_W+:F_W], sa[b][pipe[b][i].mset][w]))
                  pipe[b][i].clear[w] = 1'b1;
              end
            end
          end else if (pipe[b][i].fill) begin
            set = mt[b][find_bound(b, pipe[b][i].entry)].set;
            p = pipe[b][i].xres[`GCR_XRES_S1PERM];
            ng = p[`GCR_S1_G];
            pipe[b][i].mask = mask_of(dom);
            for (int w = 0; w < L2_WAYS; w++) begin
              if (fill_match(cx, ng, sa[b][set][w])) begin
                pipe[b][i].dup = 1'b1;
                pipe[b][i].dup_ways[w] = 1'b1;
              end
              if (pipe[b][i].mask[w] && !sa[b][set][w].v) pipe[b][i].inv_cands[w] = 1'b1;
              if (pipe[b][i].mask[w] && sa[b][set][w].v && int'(sa[b][set][w].dom) == dom)
                pipe[b][i].own_cands[w] = 1'b1;
            end
            if (flushed_now(dom)) pipe[b][i].killed = 1'b1;
          end else begin
            set = int'(pipe[b][i].req[`GCR_L2REQ_SET]);
            for (int w = 0; w < L2_WAYS; w++) begin
              if (set_match(cx, sa[b][set][w])) begin
                if (pipe[b][i].set_hit) fail($sformatf("bank %0d set %0d two matches", b, set));
                pipe[b][i].set_hit = 1'b1;
                pipe[b][i].set_ent = sa[b][set][w];
                pipe[b][i].set_idx = set;
                pipe[b][i].set_way = w;
              end
            end
          end
        end
      end
      if (mop_busy[b*NSLOTS+:NSLOTS] != busy)
        fail($sformatf("bank %0d op slots in s2 %h, model %h", b, mop_busy[b*NSLOTS+:NSLOTS], busy));
    end

    // s3
    sp_writes = 0;
    for (int b = 0; b < BANKS; b++) begin
      bit freed, retried, has_s3, expect_write, answered, taken;
      bit ev_lookup, ev_hit, ev_drop;
      int retry_dom, retry_src, lookup_src, passing, given;
      op_t op;
      logic [15:0] record_now;
      freed = 1'b0;
      retried = 1'b0;
      answered = 1'b0;
      taken = 1'b0;
      retry_dom = 0;
      retry_src = 0;
      lookup_src = 0;
      given = -1;
      // the registered record, before this cycle's retry and answers
      record_now = '0;
      for (int s = 0; s < WAITERS; s++) if (rec_src[b][s]) record_now[rec_dom[b][s]] = 1'b1;
      has_s3 = 1'b0;
      expect_write = 1'b0;
      ev_lookup = 1'b0;
      ev_hit = 1'b0;
      ev_drop = 1'b0;
      // reservations whose holder was answered in an earlier cycle pass on
      passing = -1;
      for (int i = 0; i < resv[b].size(); i++) begin
        if (answered_prev[b] && resv[b][i].src == answered_src_prev[b]) resv[b][i].pass = 1'b1;
        if (passing < 0 && resv[b][i].pass) passing = i;
      end

      if (pipe[b].size() > 0 && pipe[b][0].accept == c - 2) begin
        op = pipe[b].pop_front();
        has_s3 = 1'b1;
      end

      if (has_s3 && op.maint) begin
        for (int w = 0; w < L2_WAYS; w++) begin
          if (op.clear[w]) begin
            if (sa[b][op.mset][w].n) n_napot_mop_clear++;
            sa[b][op.mset][w].v = 1'b0;
            n_mop_clear++;
          end
        end
      end

      if (has_s3 && !op.fill && !op.maint) begin
        int dom, src;
        bit hit, set_ok, resend, detach_now;
        dom = field_dom(op.ctx);
        src = int'(op.req[`GCR_L2REQ_SRC]);
        // a re-send of a detached mshr never hits, and a lookup the fence meets here is
        // detached too
        resend = pacc_detach(op.req);
        detach_now = op.detach || (flush_fence_valid && fence_takes(flush_fence, op.ctx));
        if (resend) n_detach_resend++;
        if (!op.detach && detach_now) n_detach_s3++;
        // a set hit needs its entry still valid in s3
        set_ok = op.set_hit && (op.sp_hit || sa[b][op.set_idx][op.set_way].v);
        if (op.set_hit && !set_ok) n_hit_lost++;
        hit = (op.sp_hit || set_ok) && !op.req[`GCR_L2REQ_FORCED] && !resend && key_valid[dom];
        ev_lookup = 1'b1;
        ev_hit = hit;
        lookup_src = src;
        answered = 1'b1;
        if (hit) begin
          oqe_t q;
          q.rsp = '0;
          if (op.sp_hit) begin
            q.rsp[`GCR_L2RSP_XRES] =
                hit_xres(op.sp_ent.e, int'(op.sp_ent.size), field_kind(op.ctx));
            n_sp_hit++;
          end else begin
            q.rsp[`GCR_L2RSP_XRES] =
                hit_xres(op.set_ent.e, way_size(op.set_ent), field_kind(op.ctx));
            if (op.set_ent.n) n_napot_hit++;
          end
          q.rsp[`GCR_L2RSP_DETACH] = detach_now;
          q.waiters = 64'd1 << src;
          oq[b].push_back(q);
          n_hit++;
        end else begin
          int k;
          bit private_walk;
          // a private miss joins nothing, and nothing joins a private walk
          private_walk = req_private(op.req);
          if (private_walk) n_private++;
          k = -1;
          for (int i = 0; i < mt[b].size(); i++) begin
            if (!private_walk && !detach_now && !mt[b][i].pacc[`GCR_PACC_PRIVATE] &&
                !mt[b][i].detached && walk_key_eq(mt[b][i].ctx, op.ctx))
              k = i;
          end
          if (k >= 0) begin
            mt[b][k].waiters[src] = 1'b1;
            if (op.req[`GCR_L2REQ_CT]) mt[b][k].ct_any = 1'b1;
            n_join++;
            if (op.req[`GCR_L2REQ_FORCED]) n_forced_join++;
          end else begin
            int r;
            r = -1;
            for (int i = 0; i < resv[b].size(); i++)
            if (resv[b][i].src == src) begin
              if (r >= 0) fail("two reservations for one source");
              if (resv[b][i].dom != dom) fail("reservation of a source in another domain");
              r = i;
            end
            // a new miss takes a free entry only while no source is recorded
            if (r >= 0 || (mt_free[b] > 0 && record_now == '0)) begin
              mte_t m;
              if (r >= 0) begin
                if (resv[b][r].pass) fail("holder of a passing reservation missed again");
                taken = 1'b1;
                n_resv_taken++;
                resv[b].delete(r);
                if (passing == r) passing = -1;
                else if (passing > r) passing--;
              end else begin
                mt_free[b]--;
              end
              m.ctx = op.ctx;
              m.keygen = op.req[`GCR_L2REQ_KEYGEN];
              m.set = int'(op.req[`GCR_L2REQ_SET]);
              m.ct = op.req[`GCR_L2REQ_CT];
              m.ct_any = op.req[`GCR_L2REQ_CT];
              m.waiters = 64'd1 << src;
              m.pacc = op.req[`GCR_L2REQ_PACC];
              m.pacc[`GCR_PACC_DETACH] = detach_now;
              m.detached = detach_now;
              if (detach_now) n_detach_alloc++;
              m.slot = lowest(16'(obs_alloc[b*MISS_ENTRIES+:MISS_ENTRIES]));
              m.dut = -1;
              if (m.slot < 0) fail($sformatf("bank %0d allocation took no entry", b));
              for (int i = 0; i < mt[b].size(); i++)
              if (mt[b][i].slot == m.slot) fail($sformatf("bank %0d entry %0d taken twice", b, m.slot));
              mt[b].push_back(m);
              if (private_walk) n_private_alloc++;
              n_alloc++;
            end else begin
              oqe_t q;
              q.rsp = '0;
              q.rsp[`GCR_L2RSP_RETRY] = 1'b1;
              q.rsp[`GCR_L2RSP_DETACH] = detach_now;
              q.waiters = 64'd1 << src;
              oq[b].push_back(q);
              retried   = 1'b1;
              answered  = 1'b0;
              retry_dom = dom;
              retry_src = src;
              n_retry++;
            end
          end
        end
      end

      if (has_s3 && op.fill) begin
        int k, dom, set, size, way;
        bit ok, current, live, cache, retry, unused, in_place;
        logic [6:0] s1p;
        logic [5:0] gp;
        oqe_t q;
        mte_t m;
        k = find_bound(b, op.entry);
        m = mt[b][k];
        dom = field_dom(m.ctx);
        set = m.set;
        size = int'(op.xres[`GCR_XRES_SIZE]);
        ok = (op.xres[`GCR_XRES_STATUS] == `GCR_ST_OK);
        // a retried update and a leaf with A clear at a stage of the result are not cached
        retry = op.xres[`GCR_XRES_URETRY];
        s1p = op.xres[`GCR_XRES_S1PERM];
        gp = op.xres[`GCR_XRES_GPERM];
        unused = (op.xres[`GCR_XRES_S1VALID] && !s1p[`GCR_S1_A]) ||
            (field_kind(m.ctx) != KIND_S && !gp[`GCR_GS_A]);
        if (retry && $countones(m.waiters) != 1) fail("update retry of a walk with several waiters");
        current = key_valid[dom] && (m.keygen == key_gen[dom*2+:2]);
        live = !op.killed && !flushed_now(dom) && !fill_fenced(m.ctx, op.xres);
        if (ok && !retry && !unused && current && !op.killed && !flushed_now(dom) && !live)
          n_fill_fenced++;
        // a detached walk answers its waiters and fills nothing
        cache = ok && !retry && !unused && current && live && !m.detached && !op.detach;
        if (op.detach) n_detach_wres++;
        if (ok && !retry && !unused && current && live && (m.detached || op.detach))
          n_detach_fill++;
        n_fill++;
        if (retry) n_uretry++;
        if (!ok) n_fault++;
        else if (retry) begin
        end else if (unused) n_unused++;
        else if (!key_valid[dom]) n_unkeyed++;
        else if (!current) n_stale++;
        else if (!live) n_killed++;
        // the newest fill overwrites the first matching way of its mask in place and clears
        // any other matching way; without one it takes a victim
        in_place = (op.dup_ways & op.mask) != '0;
        if (cache && size <= SIZE_64K && (in_place || (op.inv_cands | op.own_cands) != '0)) begin
          expect_write = 1'b1;
          way = int'(obs_way[b*4+:4]);
          if (!obs_set_write[b]) begin
            fail($sformatf("bank %0d fill of set %0d not written", b, set));
          end else if (in_place) begin
            if (way != lowest(op.dup_ways & op.mask))
              fail($sformatf("bank %0d fill wrote way %0d, its matching way is %0d", b, way,
                             lowest(op.dup_ways & op.mask)));
            n_dup++;
            n_in_place++;
            if (sa[b][set][way].n) n_in_place_napot++;
          end else if (op.inv_cands != '0) begin
            if (way != lowest(op.inv_cands))
              fail($sformatf(
                   "bank %0d fill took way %0d, lowest invalid candidate is %0d",
                   b,
                   way,
                   lowest(
                       op.inv_cands
                   )
                   ));
          end else begin
            if (!op.own_cands[way])
              fail($sformatf(
                   "bank %0d fill took way %0d outside its own candidates %h", b, way, op.own_cands
                   ));
            victim_log_bank.push_back(b);
            victim_log_set.push_back(set);
            victim_log_way.push_back(way);
          end
          if (sa[b][set][way].v && int'(sa[b][set][way].dom) != dom)
            fail($sformatf(
                 "bank %0d fill evicted domain %0d for domain %0d", b, sa[b][set][way].dom, dom));
          for (int w = 0; w < L2_WAYS; w++) begin
            if (op.dup_ways[w]) begin
              sa[b][set][w].v = 1'b0;
              sa[b][set][w].n = 1'b0;
            end
          end
          sa[b][set][way].v = 1'b1;
          sa[b][set][way].n = (size == SIZE_64K);
          if (size == SIZE_64K) n_napot_fill++;
          sa[b][set][way].kind = m.ctx[`GCR_CTX_KIND];
          sa[b][set][way].dom = 4'(dom);
          sa[b][set][way].e = new_entry(m.ctx, op.xres);
          written_set[b] = set;
          written_way[b] = way;
          n_set_write++;
        end else if (cache && size <= SIZE_64K) begin
          n_no_way++;
          ev_drop = 1'b1;
        end
        if (cache && size >= SIZE_2M && op.mask != '0) begin
          sp_next.kind = m.ctx[`GCR_CTX_KIND];
          sp_next.dom = 4'(dom);
          sp_next.size = 3'(size);
          sp_next.e = new_entry(m.ctx, op.xres);
          sp_next_valid = 1'b1;
          sp_writes++;
          if (!dut.sp_wr_valid) fail($sformatf("bank %0d superpage write not sent", b));
        end else if (cache && size >= SIZE_2M) begin
          n_no_way++;
          ev_drop = 1'b1;
        end
        q.rsp = '0;
        q.rsp[`GCR_L2RSP_XRES] = op.xres;
        q.rsp[`GCR_L2RSP_WALK] = 1'b1;
        q.rsp[`GCR_L2RSP_EPOCH] = `GCR_EPOCH_W'(op.epoch);
        q.rsp[`GCR_L2RSP_DETACH] = m.detached || op.detach;
        q.waiters = m.waiters;
        oq[b].push_back(q);
        mt[b].delete(k);
        freed = 1'b1;
      end

      if (obs_set_write[b] && !expect_write) fail($sformatf("bank %0d wrote the set array", b));

      // counter events of the op in s3
      if (stat_lookup[b] != ev_lookup || stat_hit[b] != ev_hit || stat_retry[b] != retried ||
          stat_drop[b] != ev_drop)
        fail($sformatf(
             "bank %0d events lookup %0b hit %0b retry %0b drop %0b, model %0b %0b %0b %0b",
             b,
             stat_lookup[b],
             stat_hit[b],
             stat_retry[b],
             stat_drop[b],
             ev_lookup,
             ev_hit,
             retried,
             ev_drop
             ));
      if ((ev_lookup || ev_drop) && int'(stat_domain[b*4+:4]) != field_dom(op.ctx))
        fail($sformatf("bank %0d event domain %0d, model %0d", b, stat_domain[b*4+:4],
                       field_dom(op.ctx)));

      // free event: a fill's free, else a passing reservation, else an entry left free
      // while sources are recorded
      if (!freed && passing >= 0) begin
        resv[b].delete(passing);
        n_lapse++;
        freed = 1'b1;
      end
      if (!freed && mt_free[b] > 0 && record_now != '0) begin
        mt_free[b]--;
        n_spare++;
        freed = 1'b1;
      end
      if (freed) begin
        if (record_now != '0) begin
          int pick, holder;
          resv_t rv;
          pick = -1;
          for (int i = 0; i < NDOMAINS; i++) begin
            int d;
            d = rr_start[b] + i;
            if (d >= NDOMAINS) d -= NDOMAINS;
            if (pick < 0 && record_now[d]) pick = d;
          end
          // then the domain's next recorded source after the last one it was given
          holder = -1;
          for (int s = 0; s < WAITERS; s++)
          if (holder < 0 && s > last_src[b][pick] && rec_src[b][s] && rec_dom[b][s] == pick)
            holder = s;
          for (int s = 0; s < WAITERS; s++)
          if (holder < 0 && rec_src[b][s] && rec_dom[b][s] == pick) holder = s;
          for (int i = 0; i < resv[b].size(); i++)
          if (resv[b][i].src == holder) fail("source given a second reservation");
          rec_src[b][holder] = 1'b0;
          last_src[b][pick] = holder;
          given = holder;
          rv.dom = pick;
          rv.src = holder;
          rv.pass = 1'b0;
          resv[b].push_back(rv);
          n_resv++;
          rr_start[b] = (pick + 1 == NDOMAINS) ? 0 : pick + 1;
          wake_exp[b] = 1'b1;
          wake_exp_dom[b] = pick;
        end else begin
          mt_free[b]++;
        end
      end
      // a source retried again in the cycle it is given an entry leaves the record all the same
      if (retried && retry_src == given) n_resv_retried++;
      if (retried && retry_src != given) begin
        rec_src[b][retry_src] = 1'b1;
        rec_dom[b][retry_src] = retry_dom;
      end
      if (answered) rec_src[b][lookup_src] = 1'b0;
      answered_prev[b] = answered && !taken;
      answered_src_prev[b] = lookup_src;
      record[b] = '0;
      for (int s = 0; s < WAITERS; s++) if (rec_src[b][s]) record[b][rec_dom[b][s]] = 1'b1;
      if (mt[b].size() + resv[b].size() + mt_free[b] != MISS_ENTRIES)
        fail($sformatf("bank %0d miss table model lost an entry", b));
    end
    if (sp_writes == 0 && dut.sp_wr_valid) fail("unexpected superpage write");

    // walk requests
    for (int w = 0; w < NWALKERS; w++) begin
      if (m_walk_valid[w] && m_walk_ready[w]) begin
        logic [WREQ_W-1:0] r;
        ctx_t cx;
        int b, e, k;
        r  = m_walk_req[w*WREQ_W+:WREQ_W];
        cx = r[`GCR_WREQ_CTX];
        b  = int'(r[`GCR_WREQ_BANK]);
        e  = int'(r[`GCR_WREQ_ENTRY]);
        k  = -1;
        for (int i = 0; i < mt[b].size(); i++) if (mt[b][i].dut < 0 && mt[b][i].slot == e) k = i;
        if (k < 0) begin
          fail($sformatf("walk request bank %0d entry %0d matches no queued miss", b, e));
        end else begin
          if (find_bound(b, e) >= 0) fail($sformatf("bank %0d entry %0d walked twice", b, e));
          if (mt[b][k].ctx != cx) fail("walk request context differs from the allocating miss");
          if (r[`GCR_WREQ_CT] < mt[b][k].ct || r[`GCR_WREQ_CT] > mt[b][k].ct_any)
            fail("walk request constant-time flag wrong");
          if (r[`GCR_WREQ_PACC] != mt[b][k].pacc)
            fail($sformatf("walk request access fields %h, allocating miss %h", r[`GCR_WREQ_PACC],
                           mt[b][k].pacc));
          mt[b][k].dut = e;
        end
        wk_retry[w] = walk_private(r) && chance(uretry_pct);
        wk_detach[w] = chance(wres_detach_pct);
        wk_state[w] = W_BUSY;
        wk_req[w]   = r;
        wk_start[w] = c;
        wk_due[w]   = hold_walks ? NEVER : c + walk_min + rnd(walk_max - walk_min + 1);
        n_walk++;
      end
    end

    // output queues: delivered waiters leave the head, then the s3 entry joins
    for (int b = 0; b < BANKS; b++) begin
      logic [63:0] taken;
      taken = 64'(m_out_taken[b*WAITERS+:WAITERS]);
      if (taken != '0) begin
        if (oq[b].size() == 0 || (taken & ~oq[b][0].waiters) != '0) begin
          fail($sformatf("bank %0d waiters %h taken, not pending", b, taken));
        end else begin
          for (int s = 0; s < WAITERS; s++) if (taken[s]) deliver(s, b, oq[b][0].rsp);
          oq[b][0].waiters &= ~taken;
        end
      end
    end
    // the s3 entries were pushed behind the old head, so only the head can empty
    for (int b = 0; b < BANKS; b++) begin
      while (oq[b].size() > 0 && oq[b][0].waiters == '0) void'(oq[b].pop_front());
      if (oq[b].size() > 4) fail($sformatf("bank %0d output queue over four", b));
    end

    // The array writes the superpage write of the last cycle's s3 now, unless this cycle's
    // flush or fence matches it, and the write replaces every entry of its domain that it
    // overlaps under the larger of the two sizes.
    if (sp_pend_valid) begin
      bit killed;
      killed = flushed_now(int'(sp_pend.dom)) ||
          (flush_fence_valid && fence_hit_sp(flush_fence, sp_pend));
      if (!dut.sp_wr_valid_reg || dut.u_sp.wr_written != !killed)
        fail($sformatf(
             "superpage write %0b written %0b, model killed %0b",
             dut.sp_wr_valid_reg,
             dut.u_sp.wr_written,
             killed
             ));
      if (killed) begin
        n_sp_killed++;
      end else begin
        sp_add = 1'b1;
        for (int j = spm.size() - 1; j >= 0; j--) begin
          if (sp_dup(spm[j], sp_pend)) begin
            n_dup++;
            if (spm[j].size > sp_pend.size) n_sp_replace[0]++;
            else if (spm[j].size == sp_pend.size) n_sp_replace[1]++;
            else n_sp_replace[2]++;
            spm.delete(j);
          end
        end
      end
    end else if (dut.sp_wr_valid_reg) begin
      fail("superpage write registered without one sent");
    end

    // array updates at the end of the cycle
    if (flush_domain_valid) begin
      n_flush++;
      for (int b = 0; b < BANKS; b++)
      for (int s = 0; s < SETS; s++)
      for (int w = 0; w < L2_WAYS; w++)
      if (sa[b][s][w].v && flushed_now(int'(sa[b][s][w].dom))) sa[b][s][w].v = 1'b0;
      for (int j = spm.size() - 1; j >= 0; j--) if (flushed_now(int'(spm[j].dom))) spm.delete(j);
    end

    // fence clears act on the entries valid at the start of the cycle
    if (flush_fence_valid) begin
      for (int b = 0; b < BANKS; b++)
      for (int s = 0; s < SETS; s++)
      for (int w = 0; w < L2_WAYS; w++)
      if (sa[b][s][w].v && fence_clears(flush_fence, sa[b][s][w]) &&
          !(written_set[b] == s && written_way[b] == w)) begin
        if (sa[b][s][w].n && flush_fence[`GCR_FENCE_AV] &&
            int'(sa[b][s][w].kind) == napot_kind(int'(flush_fence[`GCR_FENCE_TYPE])))
          n_napot_clear[int'(sa[b][s][w].kind)]++;
        sa[b][s][w].v = 1'b0;
        sa[b][s][w].n = 1'b0;
        n_fence_clear++;
      end
      for (int j = spm.size() - 1; j >= 0; j--) begin
        if (fence_hit_sp(flush_fence, spm[j])) begin
          spm.delete(j);
          n_sp_fence_clear++;
        end
      end
    end

    // the superpage write lands after the clears, and the next one moves up
    if (sp_add) begin
      spm.push_back(sp_pend);
      n_sp_write++;
    end
    sp_pend = sp_next;
    sp_pend_valid = sp_next_valid;
    sp_next_valid = 1'b0;

    // The fence detaches the live entries of the contexts it matches, after this cycle's
    // joins and allocations, and the lookups now in s1 and s2. An entry still queued asks
    // for a detached walk; one already granted keeps its request as presented.
    if (flush_fence_valid) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < mt[b].size(); i++) begin
          if (fence_takes(flush_fence, mt[b][i].ctx)) begin
            if (!mt[b][i].detached) n_detach_entry++;
            mt[b][i].detached = 1'b1;
            if (obs_queued[b*MISS_ENTRIES+mt[b][i].slot]) begin
              if (!mt[b][i].pacc[`GCR_PACC_DETACH]) n_detach_queued++;
              mt[b][i].pacc[`GCR_PACC_DETACH] = 1'b1;
            end
          end
        end
        if (inreg_v[b] && fence_takes(flush_fence, ms_req[inreg_src[b]][`GCR_L2REQ_CTX])) begin
          if (!inreg_detach[b]) n_detach_input++;
          inreg_detach[b] = 1'b1;
        end
        for (int i = 0; i < pipe[b].size(); i++) begin
          if (!pipe[b][i].fill && !pipe[b][i].maint && !pipe[b][i].detach &&
              fence_takes(flush_fence, pipe[b][i].ctx)) begin
            pipe[b][i].detach = 1'b1;
            if (pipe[b][i].accept == c) n_detach_s1++;
            else n_detach_pipe++;
          end
        end
      end
      // the walkers of this bench mark their walks of a matching context as a walker would
      for (int w = 0; w < NWALKERS; w++) begin
        if (wk_state[w] == W_BUSY && fence_takes(flush_fence, wk_req[w][`GCR_WREQ_CTX]))
          wk_detach[w] = 1'b1;
      end
    end

    // wake-ups reach the requesters
    for (int b = 0; b < BANKS; b++) begin
      if (m_wake_valid[b]) begin
        n_wake++;
        wake_sources(b, int'(m_wake_domain[b*4+:4]));
      end
    end
  endfunction

  // lookup-starvation hold
  //
  // A cycle counts when a lookup at the bank input or a walk result for the bank waits while
  // a probe or scan read is offered or lookups are held for probes, and nothing enters s1.
  // The hold is expected from 2S counted cycles in a row up to and including the entry.
  localparam int STARVE_CYCLES = 2 * SETS;
  int sv_run[BANKS];
  int sv_first[BANKS];
  bit sv_open[BANKS];
  bit sv_prev[BANKS];
  // last rise with the first counted cycle of its run, last fall, last entry and its walker
  // (-1 for a lookup), and the last cycle in which an op was offered or lookups were held
  int sv_rise[BANKS];
  int sv_rise_first[BANKS];
  int sv_fall[BANKS];
  int sv_enter[BANKS];
  int sv_enter_walker[BANKS];
  int sv_offer_last[BANKS];
  int n_starve_hold, n_starve_open;

  function automatic void starve_clear(input int b);
    sv_rise[b] = -1;
    sv_rise_first[b] = -1;
    sv_fall[b] = -1;
    sv_enter[b] = -1;
    sv_enter_walker[b] = -1;
  endfunction

  function automatic void starve_step();
    for (int b = 0; b < BANKS; b++) begin
      bit waits, enters, offered, counted, want;
      int walker;
      if (rst) begin
        sv_run[b]  = 0;
        sv_open[b] = 1'b0;
        sv_prev[b] = 1'b0;
      end else begin
        waits  = s_req_valid[b];
        enters = s_req_valid[b] && s_req_ready[b];
        walker = -1;
        for (int w = 0; w < NWALKERS; w++) begin
          logic [WRES_W-1:0] r;
          r = s_wres[w*WRES_W+:WRES_W];
          if (s_wres_valid[w] && int'(r[`GCR_WRES_BANK]) == b) begin
            waits = 1'b1;
            if (s_wres_ready[w]) begin
              enters = 1'b1;
              walker = w;
            end
          end
        end
        offered = mop_valid[b] || lookup_block;
        counted = waits && offered && !enters;
        want = sv_run[b] >= STARVE_CYCLES;
        if (!sv_open[b] && mop_starve[b] !== want)
          fail($sformatf("bank %0d starvation hold %0b after %0d counted cycles, expected %0b", b,
                         mop_starve[b], sv_run[b], want));
        if (mop_starve[b] && !sv_prev[b]) begin
          n_starve_hold++;
          sv_rise[b] = cyc;
          sv_rise_first[b] = sv_first[b];
        end
        if (!mop_starve[b] && sv_prev[b]) sv_fall[b] = cyc;
        sv_prev[b] = mop_starve[b];
        if (enters) begin
          sv_enter[b] = cyc;
          sv_enter_walker[b] = walker;
          sv_open[b] = 1'b0;
        end
        if (offered) sv_offer_last[b] = cyc;
        if (counted) begin
          if (sv_run[b] == 0) sv_first[b] = cyc;
          sv_run[b]++;
        end else begin
          // The rule clears the count here but ends the hold only at the entry, so a bank
          // whose hold is cut short without one is left unchecked until its next entry.
          if (want && !enters) begin
            sv_open[b] = 1'b1;
            n_starve_open++;
          end
          sv_run[b] = 0;
        end
      end
    end
  endfunction

  // stimulus

  // fence side: slot filters, and one maintenance op per bank held until taken
  logic [F_W-1:0] tb_filter[NSLOTS];
  bit tb_active[NSLOTS];
  int tb_until[NSLOTS];
  int tb_last_slot = NSLOTS - 1;
  bit mp_valid[BANKS];
  int mp_set[BANKS];
  logic [NSLOTS-1:0] mp_slots[BANKS];
  bit bc_valid = 1'b0;
  logic [F_W-1:0] bc_filter;
  int fence_pct = 0;
  int mop_pct = 0;
  int block_pct = 0;
  // banks given a new scan read in every cycle, so that their op inputs never drop
  bit stream_on[BANKS];
  logic [NSLOTS-1:0] stream_slots;

  function automatic logic [F_W-1:0] make_filter(input int ftype, input ctx_t c, input bit av,
                                                 input bit asv, input bit vmv, input bit donly);
    logic [F_W-1:0] f;
    f = '0;
    f[`GCR_FENCE_TYPE] = 2'(ftype);
    f[`GCR_FENCE_AV] = av;
    if (av) f[`GCR_FENCE_VPN] = c[`GCR_CTX_VPN];
    f[`GCR_FENCE_ASV] = asv && ftype != 2;
    if (asv && ftype != 2) f[`GCR_FENCE_ASID] = c[`GCR_CTX_ASID];
    f[`GCR_FENCE_VMV] = (ftype == 1) || (ftype == 2 && vmv);
    if (f[`GCR_FENCE_VMV]) f[`GCR_FENCE_VMID] = c[`GCR_CTX_VMID];
    f[`GCR_FENCE_DOM] = c[`GCR_CTX_DOM];
    f[`GCR_FENCE_DONLY] = donly;
    return f;
  endfunction

  function automatic logic [F_W-1:0] random_filter(output int bank, output int set);
    ctx_t c;
    int kind, ftype;
    c = random_ctx();
    kind = field_kind(c);
    ftype = (kind == KIND_S) ? 0 : ((kind == KIND_G) ? 2 : 1 + rnd(2));
    index_of(c[`GCR_CTX_VPN], kind, int'(c[`GCR_CTX_VMID]), field_dom(c),
             tb_key_gen[field_dom(c)], bank, set);
    return make_filter(ftype, c, chance(60), chance(50), chance(60), chance(30));
  endfunction

  // start a fence in a given slot; its broadcast also clears in one cycle
  function automatic void start_fence_in(input int k, input logic [F_W-1:0] f, input int length,
                                         input bit bc);
    tb_filter[k] = f;
    tb_active[k] = 1'b1;
    tb_until[k] = cyc + length;
    tb_last_slot = k;
    if (bc) begin
      bc_valid  = 1'b1;
      bc_filter = f;
    end
  endfunction

  // start a fence in the next free slot after the last one started, so that the second
  // slot of each core takes fences as often as the first
  function automatic int start_fence(input logic [F_W-1:0] f, input int length, input bit bc);
    for (int i = 1; i <= NSLOTS; i++) begin
      int k;
      k = (tb_last_slot + i) % NSLOTS;
      if (!tb_active[k]) begin
        start_fence_in(k, f, length, bc);
        return k;
      end
    end
    return -1;
  endfunction

  function automatic void fence_drive();
    if (random_mode && !rst && fence_pct > 0) begin
      for (int k = 0; k < NSLOTS; k++) if (tb_active[k] && cyc >= tb_until[k]) tb_active[k] = 1'b0;
      if (chance(fence_pct) && !flush_domain_valid) begin
        int bank, set, k;
        logic [F_W-1:0] f;
        f = random_filter(bank, set);
        k = start_fence(f, 5 + rnd(80), chance(50));
        if (k >= 0 && !mp_valid[bank] && f[`GCR_FENCE_AV]) begin
          mp_valid[bank] = 1'b1;
          mp_set[bank] = set;
          mp_slots[bank] = NSLOTS'(1) << k;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (!mp_valid[b] && chance(mop_pct)) begin
          logic [NSLOTS-1:0] slots;
          for (int k = 0; k < NSLOTS; k++) slots[k] = tb_active[k] && chance(60);
          if (slots != '0) begin
            mp_valid[b] = 1'b1;
            mp_set[b] = rnd(SETS);
            mp_slots[b] = slots;
          end
        end
      end
      lookup_block = chance(block_pct);
    end
    for (int k = 0; k < NSLOTS; k++) begin
      fence_filters[k*F_W+:F_W] = tb_filter[k];
      fence_active[k] = tb_active[k] && !rst;
    end
    flush_fence_valid = bc_valid && !rst;
    flush_fence = bc_filter;
    bc_valid = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (stream_on[b] && !mp_valid[b]) begin
        mp_valid[b] = 1'b1;
        mp_set[b] = (mp_set[b] + 1) % SETS;
        mp_slots[b] = stream_slots;
      end
      mop_valid[b] = mp_valid[b] && !rst;
      mop_set[b*SET_W+:SET_W] = SET_W'(mp_set[b]);
      mop_slots[b*NSLOTS+:NSLOTS] = mp_slots[b];
    end
  endfunction

  bit random_mode = 1'b0;
  int req_pct = 30;
  int take_pct = 80;
  int inreg_pct = 90;

  // request mix of the random phases
  int mix_domains[$];
  logic [VPN_W-1:0] mix_pages[$];
  int forced_pct = 5;
  int private_pct = 0;
  int ct_pct = 10;
  int gmxr_pct = 5;
  int super_pct = 10;

  ctx_t recent[$];
  int reuse_pct = 50;

  function automatic ctx_t random_ctx();
    int kind, dom, asid, vmid;
    logic [VPN_W-1:0] vpn;
    ctx_t c;
    // recently used contexts give hits and misses that meet on one walk
    if (recent.size() > 0 && chance(reuse_pct)) return recent[rnd(recent.size())];
    dom  = mix_domains[rnd(mix_domains.size())];
    kind = rnd(3);
    asid = 1 + rnd(2);
    vmid = 3 + 2 * rnd(2);
    if (regions.size() > 0 && chance(super_pct)) begin
      int i;
      i = rnd(regions.size());
      dom = regions[i].dom;
      kind = regions[i].kind;
      if (kind != KIND_S) vmid = regions[i].vmid;
      vpn = regions[i].base + (VPN_W'(rnd(4) * 17) & low_mask(regions[i].size));
    end else begin
      vpn = mix_pages[rnd(mix_pages.size())];
    end
    c = make_ctx(vpn, kind, asid, vmid, dom, chance(gmxr_pct));
    recent.push_back(c);
    if (recent.size() > 12) void'(recent.pop_front());
    return c;
  endfunction

  function automatic void drive_step();
    // new random requests
    if (random_mode && !rst) begin
      for (int s = 0; s < WAITERS; s++) begin
        if (ms_state[s] == M_IDLE && cyc >= ms_next[s] && chance(req_pct)) begin
          resend_next = chance(resend_pct);
          send_private(s, random_ctx(), chance(forced_pct), chance(ct_pct), chance(private_pct));
        end
      end
    end
    // held retries whose wake came during the hold
    for (int s = 0; s < WAITERS; s++) begin
      if (ms_state[s] == M_RETRY && ms_wake[s] && cyc >= ms_hold[s]) begin
        ms_state[s] = M_PEND;
        ms_wake[s]  = 1'b0;
        ms_order[s] = order_count++;
      end
    end
    // walkers
    for (int w = 0; w < NWALKERS; w++) begin
      if (rst) begin
        wk_state[w] = W_IDLE;
      end else if (wk_state[w] == W_BUSY && cyc >= wk_due[w]) begin
        wk_state[w] = W_DONE;
      end else if (wk_state[w] == W_REST && cyc >= wk_due[w]) begin
        wk_state[w] = W_IDLE;
      end
      m_walk_ready[w] = !rst && wk_state[w] == W_IDLE;
      s_wres_valid[w] = !rst && wk_state[w] == W_DONE;
      if (wk_state[w] == W_DONE) begin
        logic [WRES_W-1:0] r;
        xres_t x;
        r = '0;
        x = page_table(wk_req[w][`GCR_WREQ_CTX]);
        x[`GCR_XRES_URETRY] = wk_retry[w];
        r[`GCR_WRES_XRES] = x;
        r[`GCR_WRES_BANK] = wk_req[w][`GCR_WREQ_BANK];
        r[`GCR_WRES_ENTRY] = wk_req[w][`GCR_WREQ_ENTRY];
        r[`GCR_WRES_DETACH] = wk_detach[w];
        s_wres[w*WRES_W+:WRES_W] = r;
      end
    end
    // bank input registers
    for (int b = 0; b < BANKS; b++) begin
      if (!inreg_v[b] && (!random_mode || chance(inreg_pct))) begin
        int pick;
        int seen;
        pick = -1;
        seen = 0;
        for (int s = 0; s < WAITERS; s++) begin
          if (ms_state[s] == M_PEND && ms_bank[s] == b) begin
            seen++;
            if (random_mode) begin
              if (rnd(seen) == 0) pick = s;
            end else if (pick < 0 || ms_order[s] < ms_order[pick]) begin
              pick = s;
            end
          end
        end
        if (pick >= 0) begin
          inreg_v[b] = 1'b1;
          inreg_src[b] = pick;
          ms_state[pick] = M_INREG;
        end
      end
      s_req_valid[b] = inreg_v[b];
      s_req[b*REQ_W+:REQ_W] = inreg_v[b] ? ms_req[inreg_src[b]] : '0;
    end
    // response return: per l1 at most one bank and one mshr a cycle
    m_out_taken = '0;
    for (int l = 0; l < 2 * NCORES; l++) begin
      int pick_b;
      int seen;
      pick_b = -1;
      seen   = 0;
      for (int b = 0; b < BANKS; b++) begin
        if (m_out_valid[b] && m_out_waiters[b*WAITERS+2*l+:2] != 2'b00) begin
          seen++;
          if (rnd(seen) == 0) pick_b = b;
        end
      end
      if (pick_b >= 0 && chance(take_pct)) begin
        logic [1:0] two;
        two = m_out_waiters[pick_b*WAITERS+2*l+:2];
        if (two == 2'b11) two = chance(50) ? 2'b01 : 2'b10;
        m_out_taken[pick_b*WAITERS+2*l+:2] = two;
      end
    end
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    starve_step();
    if (rst) begin
      model_reset();
      tb_epoch = 0;
    end else begin
      model_step();
      if (flush_fence_valid) tb_epoch++;
    end
  end

  always @(negedge clk) begin
    #1;
    drive_step();
    fence_drive();
  end

  // test helpers

  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit all_quiet();
    for (int s = 0; s < WAITERS; s++) if (ms_state[s] != M_IDLE) return 1'b0;
    for (int w = 0; w < NWALKERS; w++)
    if (wk_state[w] == W_BUSY || wk_state[w] == W_DONE) return 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (oq[b].size() != 0 || pipe[b].size() != 0 || mt[b].size() != 0 || inreg_v[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(input string name);
    int start;
    bit saved;
    saved = random_mode;
    random_mode = 1'b0;
    // the fence driver stops with random mode, so a lookup block it left raised would stay
    lookup_block = 1'b0;
    hold_walks = 1'b0;
    for (int w = 0; w < NWALKERS; w++)
      if (wk_state[w] == W_BUSY && wk_due[w] == NEVER) wk_due[w] = cyc;
    start = cyc;
    while (!all_quiet()) begin
      step(1);
      if (cyc - start > DRAIN_CYCLES) begin
        for (int s = 0; s < WAITERS; s++)
        if (ms_state[s] != M_IDLE)
          $display("  source %0d state %0d bank %0d", s, ms_state[s], ms_bank[s]);
        $fatal(1, "%s: traffic did not drain", name);
      end
    end
    step(40);
    random_mode = saved;
  endtask

  task automatic wait_source(input int src, input int limit);
    int start;
    start = cyc;
    while (ms_state[src] != M_IDLE) begin
      step(1);
      if (cyc - start > limit) $fatal(1, "source %0d got no response", src);
    end
  endtask

  // a page of a given bank and set, with an ordinary 4 KiB translation
  function automatic logic [VPN_W-1:0] page_at(input int bank, input int set, input int kind,
                                          input int vmid, input int dom, input int salt);
    int b, s;
    logic [VPN_W-1:0] vpn;
    xres_t x;
    for (int i = 0; i < 200000; i++) begin
      vpn = VPN_W'(mix64(64'(salt * 1000003 + i)) & 64'h3f_ffff_ffff);
      index_of(vpn, kind, vmid, dom, tb_key_gen[dom], b, s);
      x = page_table(make_ctx(vpn, kind, 1, vmid, dom, 0));
      if (b == bank && s == set && x[`GCR_XRES_STATUS] == `GCR_ST_OK &&
          x[`GCR_XRES_SIZE] == `GCR_SIZE_4K) begin
        return vpn;
      end
    end
    $fatal(1, "no page found for bank %0d set %0d", bank, set);
    return '0;
  endfunction

  function automatic void set_mask(input int dom, input logic [15:0] m);
    for (int w = 0; w < L2_WAYS; w++) way_mask[dom*L2_WAYS+w] = m[w];
  endfunction

  task automatic flush_domain(input logic [15:0] doms);
    flush_domain_valid = 1'b1;
    flush_domains = NDOMAINS'(doms);
    step(1);
    flush_domain_valid = 1'b0;
    flush_domains = '0;
  endtask

  task automatic rekey(input int dom);
    tb_key_gen[dom]   = (tb_key_gen[dom] + 1) % 4;
    key_gen[dom*2+:2] = 2'(tb_key_gen[dom]);
    n_rekey++;
    flush_domain(16'd1 << dom);
  endtask

  // directed phases

  task automatic phase_reset_edge();
    ctx_t cx;
    int   bank;
    $display("[%0d] reset: request waiting in the first cycle after reset", cyc);
    rst = 1'b1;
    step(3);
    cx = make_ctx(page_at(0, 1, KIND_S, 0, 0, 11), KIND_S, 1, 0, 0, 1'b0);
    send(0, cx, 1'b0, 1'b0);
    // the input register holds the request through the last reset cycles
    step(2);
    if (!inreg_v[ms_bank[0]]) fail("request not in the input register during reset");
    if (s_req_ready != '0) fail("ready during reset");
    rst = 1'b0;
    step(1);
    if (ms_state[0] != M_FLIGHT || ms_accept[0] != cyc - 1)
      fail("request was not taken in the first cycle after reset");
    wait_source(0, 200);
    drain("reset");
  endtask

  task automatic phase_latency();
    ctx_t cx;
    int   lat;
    $display("[%0d] hit latency", cyc);
    cx = make_ctx(page_at(2, 3, KIND_S, 0, dm(1), 21), KIND_S, 1, 0, dm(1), 1'b0);
    send(1, cx, 1'b0, 1'b0);
    wait_source(1, 200);
    if (!ms_rsp[1][`GCR_L2RSP_WALK]) fail("first lookup did not walk");
    drain("latency fill");
    take_pct = 100;
    send(2, cx, 1'b0, 1'b0);
    wait_source(2, 200);
    lat = ms_head[2] - ms_accept[2];
    if (ms_rsp[2][`GCR_L2RSP_WALK] || ms_rsp[2][`GCR_L2RSP_RETRY])
      fail("second lookup did not hit");
    if (lat != 3) fail($sformatf("hit head %0d cycles after s1, not 3", lat));
    $display(
        "  s1 in cycle %0d, head valid in cycle %0d (request at the bank input in cycle 2, head in cycle 5)",
        ms_accept[2], ms_head[2]);
    // back to back hits, one a cycle from four sources into one bank
    for (int s = 3; s < 7 && s < WAITERS; s++) send(s, cx, 1'b0, 1'b0);
    for (int s = 3; s < 7 && s < WAITERS; s++) wait_source(s, 200);
    for (int s = 4; s < 7 && s < WAITERS; s++)
      if (ms_accept[s] != ms_accept[s-1] + 1)
        fail("back-to-back lookups were not taken one a cycle");
    take_pct = 80;
    drain("latency");
  endtask

  task automatic phase_coalesce();
    ctx_t cx;
    int   walks;
    int   gaps  [4] = '{0, 0, 1, 2};
    $display("[%0d] coalescing of same-page misses", cyc);
    cx = make_ctx(page_at(1, 5, KIND_VS, 3, dm(2), 31), KIND_VS, 1, 3, dm(2), 1'b0);
    walks = n_walk;
    walk_min = 40;
    walk_max = 40;
    // the same page from several sources, back to back and with gaps; the forced request of
    // source 2 is private, so it walks on its own and the others share one walk
    for (int i = 0; i < 4 && i < WAITERS; i++) begin
      send(i, cx, (i == 2), (i == 3));
      step(1 + gaps[i]);
    end
    for (int i = 0; i < 4 && i < WAITERS; i++) wait_source(i, 400);
    if (n_walk - walks != 2) fail($sformatf("%0d walks for one page and a forced request", n_walk - walks));
    for (int i = 0; i < 4 && i < WAITERS; i++)
      if (!ms_rsp[i][`GCR_L2RSP_WALK]) fail($sformatf("source %0d not answered by the walk", i));
    walk_min = 1;
    walk_max = 20;
    drain("coalesce");
    // two sources in the same arb cycle: the bank takes them in consecutive cycles
    cx = make_ctx(page_at(3, 2, KIND_S, 0, dm(2), 32), KIND_S, 2, 0, dm(2), 1'b0);
    walks = n_walk;
    send(4, cx, 1'b0, 1'b0);
    send(5, cx, 1'b0, 1'b0);
    wait_source(4, 400);
    wait_source(5, 400);
    if (n_walk - walks != 1) fail("two same-cycle misses walked twice");
    drain("coalesce same cycle");
  endtask

  function automatic bit in_table(input int b, input int src);
    for (int i = 0; i < mt[b].size(); i++) if (mt[b][i].waiters[src]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int holder_of(input int b, input int src);
    for (int i = 0; i < resv[b].size(); i++) if (resv[b][i].src == src) return i;
    return -1;
  endfunction

  // next source of a list after the last one served, in round robin order
  function automatic int next_after(input int last, ref int list[$]);
    foreach (list[i]) if (list[i] > last) return i;
    return 0;
  endfunction

  task automatic phase_table_full();
    int b;
    int dom_a, dom_b;
    int waiting_a[$];
    int waiting_b[$];
    int turn, pick, want;
    int taken, lapses;
    int racer, holder, late, early, next;
    logic [VPN_W-1:0] shared;
    $display("[%0d] miss table full, retry, reservation by domain then source, race, pass-on",
             cyc);
    if (WAITERS < MISS_ENTRIES + 10) begin
      $display("  not reachable: %0d sources cannot fill %0d entries and still miss", WAITERS,
               MISS_ENTRIES);
      return;
    end
    b = 2;
    dom_a = 0;
    dom_b = 1;
    hold_walks = 1'b1;
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      send(i, make_ctx(page_at(b, i % SETS, KIND_S, 0, dom_a, 100 + i), KIND_S, 1, 0, dom_a, 1'b0),
           1'b0, 1'b0);
    end
    step(30);
    if (mt[b].size() != MISS_ENTRIES) fail("table did not fill");

    // three misses of domain b and two of domain a find the table full
    waiting_b = {MISS_ENTRIES, MISS_ENTRIES + 2, MISS_ENTRIES + 4};
    waiting_a = {MISS_ENTRIES + 1, MISS_ENTRIES + 3};
    for (int i = 0; i < 5; i++) begin
      int src, dom;
      src = MISS_ENTRIES + i;
      dom = (i % 2 == 0) ? dom_b : dom_a;
      send(src, make_ctx(page_at(b, i % SETS, KIND_S, 0, dom, 200 + i), KIND_S, 1, 0, dom, 1'b0),
           1'b0, 1'b0);
      step(2);
    end
    step(20);
    for (int i = 0; i < 5; i++) begin
      if (ms_state[MISS_ENTRIES+i] != M_RETRY) fail("miss to a full table was not retried");
      if (!rec_src[b][MISS_ENTRIES+i]) fail("retried source not recorded");
    end

    // each free serves the next domain in turn, and within it the next source after the
    // last one it served
    turn = (rr_start[b] == dom_b) ? dom_b : dom_a;
    for (int n = 0; n < 5; n++) begin
      if (turn == dom_a && waiting_a.size() == 0) turn = dom_b;
      if (turn == dom_b && waiting_b.size() == 0) turn = dom_a;
      if (turn == dom_a) begin
        pick = next_after(last_src[b][dom_a], waiting_a);
        want = waiting_a[pick];
        waiting_a.delete(pick);
      end else begin
        pick = next_after(last_src[b][dom_b], waiting_b);
        want = waiting_b[pick];
        waiting_b.delete(pick);
      end
      taken = n_resv_taken;
      void'(release_walk(b));
      step(25);
      if (!in_table(b, want))
        fail($sformatf("free %0d did not go to source %0d of domain %0d", n, want, turn));
      if (n_resv_taken != taken + 1) fail("reserved entry not taken by its source");
      foreach (waiting_a[i]) if (in_table(b, waiting_a[i])) fail("domain a source served early");
      foreach (waiting_b[i]) if (in_table(b, waiting_b[i])) fail("domain b source served early");
      turn = (turn == dom_a) ? dom_b : dom_a;
    end

    // a new miss of the holder's own domain is refused the entry reserved for the holder
    holder = MISS_ENTRIES + 5;
    racer = MISS_ENTRIES + 6;
    send(holder, make_ctx(page_at(b, 5, KIND_S, 0, dom_b, 205), KIND_S, 1, 0, dom_b, 1'b0), 1'b0,
         1'b0);
    step(15);
    if (ms_state[holder] != M_RETRY) fail("holder's miss was not retried");
    ms_hold[holder] = cyc + 60;
    taken = n_resv_taken;
    void'(release_walk(b));
    step(10);
    if (holder_of(b, holder) < 0) fail("no entry reserved for the holder");
    send(racer, make_ctx(page_at(b, 6, KIND_S, 0, dom_b, 206), KIND_S, 1, 0, dom_b, 1'b0), 1'b0,
         1'b0);
    step(20);
    if (ms_state[racer] != M_RETRY) fail("new miss took the entry reserved for another source");
    if (holder_of(b, holder) < 0) fail("reservation lost to a new miss");
    step(60);
    if (!in_table(b, holder)) fail("holder did not take its entry after its hold");
    if (n_resv_taken != taken + 1) fail("holder's entry not counted as taken");

    // A holder whose lookup joins a walk passes its reservation on. Two sources of domain a
    // miss on one page, the early one takes its entry and starts the walk, and the late one
    // joins it when its hold ends, handing its entry to the next recorded source.
    early = MISS_ENTRIES + 7;
    late = MISS_ENTRIES + 8;
    next = MISS_ENTRIES + 9;
    shared = page_at(b, 7, KIND_S, 0, dom_a, 207);
    send(early, make_ctx(shared, KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
    step(2);
    send(late, make_ctx(shared, KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
    step(20);
    if (ms_state[early] != M_RETRY || ms_state[late] != M_RETRY) fail("shared page not retried");
    ms_hold[late] = cyc + 120;
    // the racer of domain b is still recorded, so three frees serve all three
    for (int n = 0; n < 3; n++) begin
      void'(release_walk(b));
      step(12);
    end
    step(20);
    if (!in_table(b, early) || !in_table(b, racer)) fail("early source or racer not served");
    if (holder_of(b, late) < 0) fail("no entry reserved for the late source");
    send(next, make_ctx(page_at(b, 8, KIND_S, 0, dom_b, 208), KIND_S, 1, 0, dom_b, 1'b0), 1'b0,
         1'b0);
    step(20);
    if (ms_state[next] != M_RETRY) fail("miss with an entry held for another source not retried");
    lapses = n_lapse;
    step(100);
    if (!in_table(b, late)) fail("late source did not join the shared walk");
    if (holder_of(b, late) >= 0) fail("reservation of an answered source did not pass on");
    if (n_lapse != lapses + 1) fail("pass-on not seen");
    if (!in_table(b, next)) fail("passed-on entry did not reach the next recorded source");
    if (mt[b].size() != MISS_ENTRIES) fail("table not full after the pass-on");
    drain("table full");
    for (int s = 0; s < WAITERS; s++) ms_hold[s] = 0;
  endtask

  // a domain without a valid key never hits, and its fills are not written
  task automatic phase_unkeyed();
    ctx_t cx;
    int   d;
    int   writes;
    $display("[%0d] domain without a valid key", cyc);
    d  = dm(1);
    cx = make_ctx(page_at(1, 7, KIND_S, 0, d, 700), KIND_S, 1, 0, d, 1'b0);
    send(0, cx, 1'b0, 1'b0);
    wait_source(0, 300);
    send(0, cx, 1'b0, 1'b0);
    wait_source(0, 300);
    if (ms_rsp[0][`GCR_L2RSP_WALK]) fail("keyed domain did not hit");
    key_valid[d] = 1'b0;
    writes = n_set_write;
    send(0, cx, 1'b0, 1'b0);
    wait_source(0, 300);
    if (!ms_rsp[0][`GCR_L2RSP_WALK]) fail("domain without a key hit");
    send(1, make_ctx(page_at(1, 8, KIND_S, 0, d, 701), KIND_S, 1, 0, d, 1'b0), 1'b0, 1'b0);
    wait_source(1, 300);
    if (n_set_write != writes) fail("fill written for a domain without a key");
    key_valid[d] = 1'b1;
    flush_domain(16'd1 << d);
    drain("unkeyed");
  endtask

  // tables rewritten without a fence: a global fill meets a non-global entry of another
  // asid, which one lookup would also hit, so it overwrites that entry in place
  task automatic phase_global_rewrite();
    ctx_t c1, c2;
    logic [VPN_W-1:0] vpn;
    int d;
    int dups;
    $display("[%0d] global fill beside a non-global entry", cyc);
    d = dm(2);
    for (int salt = 800; salt < 900; salt++) begin
      xres_t x;
      logic [6:0] p;
      vpn = page_at(2, 9, KIND_S, 0, d, salt);
      x   = page_table(make_ctx(vpn, KIND_S, 1, 0, d, 1'b0));
      p   = x[`GCR_XRES_S1PERM];
      if (!p[`GCR_S1_G]) break;
    end
    c1 = make_ctx(vpn, KIND_S, 1, 0, d, 1'b0);
    c2 = make_ctx(vpn, KIND_S, 2, 0, d, 1'b0);
    send(0, c1, 1'b0, 1'b0);
    wait_source(0, 300);
    force_global.push_back(vpn);
    dups = n_in_place;
    send(1, c2, 1'b0, 1'b0);
    wait_source(1, 300);
    if (n_in_place != dups + 1) fail("global fill beside a non-global entry did not replace it");
    drain("global rewrite fill");
    // both asids now hit the global entry, which the page table gives for either
    lookup_expect(2, c1, 1'b0, "asid 1 after the global fill");
    lookup_expect(3, c2, 1'b0, "asid 2 after the global fill");
    flush_domain(16'd1 << d);
    force_global.delete();
    drain("global rewrite");
  endtask

  // one domain keeps every walker busy; another domain's walks still start
  task automatic phase_walker_fairness();
    int da, db, src_b, waits, worst;
    $display("[%0d] walker allocation across domains", cyc);
    da = dm(3);
    db = dm(4);
    src_b = WAITERS - 1;
    walk_min = 3;
    walk_max = 6;
    worst = 0;
    for (int t = 0; t < 3000; t++) begin
      for (int s = 0; s < src_b; s++) begin
        if (ms_state[s] == M_IDLE)
          send(s, make_ctx(VPN_W'(mix64(64'(t * 64 + s)) & 64'hfff_ffff), KIND_S, 1, 0, da, 1'b0),
               1'b0, 1'b0);
      end
      if (ms_state[src_b] == M_IDLE) begin
        if (t > 0) begin
          waits = cyc - ms_sent[src_b];
          if (waits > worst) worst = waits;
        end
        send(src_b, make_ctx(VPN_W'(mix64(64'(t + 99999)) & 64'hfff_ffff), KIND_S, 1, 0, db, 1'b0),
             1'b0, 1'b0);
      end
      step(1);
    end
    $display("  longest miss of the quiet domain: %0d cycles", worst);
    if (worst > 40 * NDOMAINS) fail("quiet domain's walks were starved");
    walk_min = 1;
    walk_max = 20;
    drain("walker fairness");
  endtask

  task automatic phase_race();
    int b, set;
    logic [VPN_W-1:0] pages[4];
    $display("[%0d] fills racing lookups to one set", cyc);
    b   = 1;
    set = 6;
    for (int i = 0; i < 4; i++) pages[i] = page_at(b, set, KIND_S, 0, dm(3), 300 + i);
    // one page cached, then misses and hits to the set around every fill
    send(0, make_ctx(pages[0], KIND_S, 1, 0, dm(3), 1'b0), 1'b0, 1'b0);
    wait_source(0, 300);
    for (int round = 0; round < 24; round++) begin
      walk_min = 4 + round % 5;
      walk_max = walk_min;
      for (int s = 0; s < 8 && s < WAITERS; s++) begin
        if (ms_state[s] == M_IDLE)
          send(s, make_ctx(pages[(s+round)%4], KIND_S, 1, 0, dm(3), 1'b0), 1'b0, 1'b0);
        step(round % 3);
      end
      step(round % 7);
    end
    walk_min = 1;
    walk_max = 20;
    drain("race");
  endtask

  // plru isolation: the same accesses of domain b in two sets give the same
  // victims, whatever domain a does in one of them
  task automatic phase_plru_isolation(input bit interleaved);
    int b, dom_a, dom_b, half, set_x, set_y, first;
    logic [VPN_W-1:0] bx[16], by[16], ay[16];
    logic [15:0] low, high;
    $display("[%0d] plru isolation between disjoint masks (%s)", cyc,
             interleaved ? "interleaved" : "halves");
    b = 0;
    dom_a = 4 % NDOMAINS;
    dom_b = 5 % NDOMAINS;
    if (dom_a == dom_b) dom_b = (dom_a + 1) % NDOMAINS;
    half  = L2_WAYS / 2;
    low   = interleaved ? 16'h5555 : (16'd1 << half) - 1;
    low   = low & ((16'd1 << L2_WAYS) - 1);
    high  = ((16'd1 << L2_WAYS) - 1) & ~low;
    set_x = interleaved ? 4 : 2;
    set_y = interleaved ? 5 : 3;
    set_mask(dom_b, low);
    set_mask(dom_a, high);
    // both sets start empty, so that domain b's entries take the same ways
    flush_domain(16'hffff);
    for (int i = 0; i < 16; i++) begin
      bx[i] = page_at(b, set_x, KIND_S, 0, dom_b, 400 + i);
      by[i] = page_at(b, set_y, KIND_S, 0, dom_b, 500 + i);
      ay[i] = page_at(b, set_y, KIND_S, 0, dom_a, 600 + i);
    end
    for (int i = 0; i < half; i++) begin
      send(0, make_ctx(bx[i], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
      send(0, make_ctx(by[i], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
    end
    first = victim_log_way.size();
    for (int round = 0; round < 3 * half; round++) begin
      int pick;
      // domain a churns its own ways of set y
      for (int j = 0; j < 3; j++) begin
        send(1, make_ctx(ay[rnd(16)], KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
        wait_source(1, 300);
      end
      // domain b touches one page, then fills a new one, in both sets
      pick = rnd(half);
      send(0, make_ctx(bx[pick], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
      send(0, make_ctx(by[pick], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
      send(1, make_ctx(ay[rnd(16)], KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
      wait_source(1, 300);
      send(0, make_ctx(bx[half+round%(16-half)], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
      send(0, make_ctx(by[half+round%(16-half)], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
    end
    begin
      int wx[$], wy[$];
      for (int i = first; i < victim_log_way.size(); i++) begin
        if (victim_log_bank[i] == b && victim_log_set[i] == set_x) wx.push_back(victim_log_way[i]);
        if (victim_log_bank[i] == b && victim_log_set[i] == set_y && low[victim_log_way[i]])
          wy.push_back(victim_log_way[i]);
      end
      if (wx.size() == 0) fail("plru isolation: no plru victims seen");
      if (wx.size() != wy.size()) fail("plru isolation: victim counts differ");
      for (int i = 0; i < wx.size() && i < wy.size(); i++)
      if (wx[i] != wy[i])
        fail($sformatf(
             "plru isolation: victim %0d is way %0d in set x, %0d in set y", i, wx[i], wy[i]));
      $display("  %0d victims compared", wx.size());
    end
    drain("plru");
    set_mask(dom_a, 16'hffff);
    set_mask(dom_b, 16'hffff);
    flush_domain((16'd1 << dom_a) | (16'd1 << dom_b));
  endtask

  // fences: a probe beside a lookup that read the set before the clear, a
  // fill checked against a running fence, one-cycle clears and a scan
  task automatic fence_op(input int bank, input int set, input logic [NSLOTS-1:0] slots);
    mp_valid[bank] = 1'b1;
    mp_set[bank] = set;
    mp_slots[bank] = slots;
    while (mp_valid[bank]) step(1);
  endtask

  task automatic phase_fences();
    ctx_t cx, cy, cz[4];
    int k, lost, fenced, cleared;
    $display("[%0d] fences: probe, fill check, one-cycle clear, scan", cyc);
    cx = make_ctx(page_at(1, 2, KIND_S, 0, dm(0), 41), KIND_S, 1, 0, dm(0), 1'b0);
    send(0, cx, 1'b0, 1'b0);
    wait_source(0, 500);
    drain("fence setup");
    send(1, cx, 1'b0, 1'b0);
    wait_source(1, 200);
    if (ms_rsp[1][`GCR_L2RSP_WALK]) fail("page not cached before the probe");

    // the probe issues first; the waiting lookup reads the set one cycle later
    lost = n_hit_lost;
    k = start_fence(make_filter(0, cx, 1'b1, 1'b1, 1'b0, 1'b0), 1000, 1'b1);
    send(2, cx, 1'b0, 1'b0);
    fence_op(1, 2, NSLOTS'(1) << k);
    wait_source(2, 500);
    if (!ms_rsp[2][`GCR_L2RSP_WALK]) fail("lookup behind the probe hit the cleared entry");
    if (n_hit_lost == lost) fail("the lookup behind the probe did not read the set before the clear");
    drain("probe");
    tb_active[k] = 1'b0;

    // a walk that finishes while a matching fence runs is not written
    cy = make_ctx(page_at(3, 1, KIND_S, 0, dm(0), 43), KIND_S, 1, 0, dm(0), 1'b0);
    hold_walks = 1'b1;
    send(3, cy, 1'b0, 1'b0);
    step(20);
    fenced = n_fill_fenced;
    k = start_fence(make_filter(0, cy, 1'b1, 1'b0, 1'b0, 1'b0), 1000, 1'b1);
    step(1);
    void'(release_walk(-1));
    hold_walks = 1'b0;
    wait_source(3, 500);
    if (n_fill_fenced == fenced) fail("fill during a matching fence was not checked");
    tb_active[k] = 1'b0;
    drain("fill check");
    send(4, cy, 1'b0, 1'b0);
    wait_source(4, 500);
    if (!ms_rsp[4][`GCR_L2RSP_WALK]) fail("fill written while a matching fence ran");
    drain("fill check lookup");

    // one-cycle clear of kind S by a fence without filters
    cleared = n_fence_clear;
    k = start_fence(make_filter(0, cx, 1'b0, 1'b0, 1'b0, 1'b0), 3, 1'b1);
    step(5);
    tb_active[k] = 1'b0;
    if (n_fence_clear == cleared) fail("fence without filters cleared nothing");
    send(5, cx, 1'b0, 1'b0);
    wait_source(5, 500);
    if (!ms_rsp[5][`GCR_L2RSP_WALK]) fail("entry survived the one-cycle clear");
    drain("clear");

    // scan of every set by ASID: the other ASID's pages stay
    for (int i = 0; i < 4; i++) begin
      cz[i] = make_ctx(page_at(i, i + 1, KIND_S, 0, dm(0), 50 + i), KIND_S, 1 + (i % 2), 0, dm(0),
                       1'b0);
      send(6 + i, cz[i], 1'b0, 1'b0);
    end
    for (int i = 0; i < 4; i++) wait_source(6 + i, 500);
    drain("scan setup");
    k = start_fence(make_filter(0, cz[0], 1'b0, 1'b1, 1'b0, 1'b0), 100000, 1'b1);
    for (int set = 0; set < SETS; set++) begin
      for (int b = 0; b < BANKS; b++) begin
        mp_valid[b] = 1'b1;
        mp_set[b] = set;
        mp_slots[b] = NSLOTS'(1) << k;
      end
      while (mp_valid[0] || mp_valid[1] || mp_valid[2] || mp_valid[3]) step(1);
    end
    step(3);
    tb_active[k] = 1'b0;
    for (int i = 0; i < 4; i++) send(10 + i, cz[i], 1'b0, 1'b0);
    for (int i = 0; i < 4; i++) begin
      wait_source(10 + i, 500);
      if (ms_rsp[10+i][`GCR_L2RSP_WALK] != (i % 2 == 0))
        fail($sformatf("page of asid %0d after the asid scan: walk %0b", 1 + (i % 2),
                       ms_rsp[10+i][`GCR_L2RSP_WALK]));
    end
    drain("scan");

    // Both waiters of one walk get the fence count of the fill's s1 cycle, here after 70
    // broadcasts of another domain's fence, so the count has wrapped.
    begin
      ctx_t cw, cother;
      int epoch_before;
      cw = make_ctx(page_at(2, 3, KIND_S, 0, dm(0), 60), KIND_S, 1, 0, dm(0), 1'b0);
      cother = make_ctx(page_at(2, 3, KIND_S, 0, dm(1), 61), KIND_S, 1, 0, dm(1), 1'b0);
      hold_walks = 1'b1;
      send(14, cw, 1'b0, 1'b0);
      send(15, cw, 1'b0, 1'b0);
      step(20);
      epoch_before = tb_epoch;
      for (int i = 0; i < 70; i++) begin
        k = start_fence(make_filter(0, cother, 1'b0, 1'b0, 1'b0, 1'b1), 1, 1'b1);
        step(1);
        tb_active[k] = 1'b0;
      end
      step(2);
      if (tb_epoch != epoch_before + 70) fail($sformatf("%0d fences broadcast, 70 expected", tb_epoch - epoch_before));
      void'(release_walk(-1));
      hold_walks = 1'b0;
      wait_source(14, 500);
      wait_source(15, 500);
      for (int src = 14; src < 16; src++) begin
        if (!ms_rsp[src][`GCR_L2RSP_WALK] ||
            ms_rsp[src][`GCR_L2RSP_EPOCH] != `GCR_EPOCH_W'(epoch_before + 70))
          fail($sformatf("waiter %0d of the walk: walk %0b epoch %0d, expected %0d", src,
                         ms_rsp[src][`GCR_L2RSP_WALK], ms_rsp[src][`GCR_L2RSP_EPOCH],
                         (epoch_before + 70) % 64));
      end
      drain("fill epoch");
    end
  endtask

  // The array writes a superpage fill in the cycle after its s3. A fence broadcast or a
  // domain flush in that cycle, which the bank's fill check in s3 did not see, must drop
  // the write, so a later lookup of the page walks again.
  task automatic phase_sp_write_race();
    int d, k, killed;
    ctx_t cs;
    region_t r;
    $display("[%0d] superpage write in the cycle of a fence or flush", cyc);
    d = dm(0);
    for (int round = 0; round < 2; round++) begin
      r.dom = d;
      r.kind = KIND_S;
      r.vmid = 0;
      r.size = SIZE_2M + round;
      r.base = VPN_W'(mix64(64'(round + 4321))) & ~low_mask(r.size);
      regions.push_back(r);
      cs = make_ctx(r.base | VPN_W'(5), KIND_S, 1, 0, d, 1'b0);
      killed = n_sp_killed;
      hold_walks = 1'b1;
      send(20, cs, 1'b0, 1'b0);
      step(20);
      void'(release_walk(-1));
      hold_walks = 1'b0;
      for (int t = 0; t < 200 && !dut.sp_wr_valid; t++) step(1);
      if (!dut.sp_wr_valid) fail("superpage fill did not reach s3");
      step(1);
      if (round == 0) begin
        k = start_fence(make_filter(0, cs, 1'b1, 1'b0, 1'b0, 1'b0), 1, 1'b1);
        step(1);
        tb_active[k] = 1'b0;
      end else begin
        flush_domain(16'd1 << d);
      end
      wait_source(20, 500);
      if (n_sp_killed != killed + 1)
        fail($sformatf("superpage write of round %0d was not met by its %s", round,
                       round == 0 ? "fence" : "flush"));
      drain("superpage write race");
      send(21, cs, 1'b0, 1'b0);
      wait_source(21, 500);
      if (!ms_rsp[21][`GCR_L2RSP_WALK]) fail("superpage written in the cycle of its fence or flush");
      drain("superpage write race lookup");
      regions.delete(regions.size() - 1);
    end
  endtask

  // cycles of the last fill entering s1 and set write of each bank, and of the last superpage
  // write offered and written, for the slot sweep
  int sweep_s1_cyc[BANKS];
  int sweep_set_cyc[BANKS];
  int sweep_offer_cyc;
  int sweep_sp_cyc;

  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (dut.fill_valid[b] && dut.fill_ready[b]) sweep_s1_cyc[b] <= cyc;
      if (obs_set_write[b]) sweep_set_cyc[b] <= cyc;
    end
    if (dut.sp_wr_valid) sweep_offer_cyc <= cyc;
    if (dut.u_sp.wr_written) sweep_sp_cyc <= cyc;
  end

  // A covering filter turns on in the second slot of a core while the first slot of that core
  // runs a fence of another domain. The cycle is swept from before the fill enters s1 to after
  // its write, for set-array and superpage fills, in two modes. With the broadcast, as the
  // shootdown unit turns a slot on, nothing of the page is written from that cycle on and a
  // lookup after the fence walks again. The broadcast also detaches the fill's miss entry,
  // which would hide the fill check in s1 and s2, so the filter also turns on alone, and then
  // no set write and no superpage write offered by the bank comes from that cycle on.
  task automatic phase_slot_sweep();
    localparam int LEAD_FIRST = -2;
    localparam int LEAD_LAST = 6;
    localparam int STAGES = 8;
    localparam int LEADS = LEAD_LAST - LEAD_FIRST + 1;
    int d, core, k, bank, set, stage, on, lead, salt, last;
    bit broadcast, superpage, written, stage_seen[2][2][STAGES];
    string what;
    ctx_t c, other;
    logic [F_W-1:0] f;
    region_t r;
    $display("[%0d] fills against a filter turned on in the second slot of a core", cyc);
    drain("slot sweep setup");
    d = dm(0);
    other = make_ctx(page_at(0, 0, KIND_S, 0, dm(1), 990), KIND_S, 1, 0, dm(1), 1'b0);
    for (int m = 0; m < 2; m++)
    for (int i = 0; i < 2; i++) for (int st = 0; st < STAGES; st++) stage_seen[m][i][st] = 1'b0;
    for (int round = 0; round < 4 * LEADS; round++) begin
      broadcast = (round / (2 * LEADS)) == 0;
      superpage = round % 2;
      lead = LEAD_FIRST + (round / 2) % LEADS;
      core = (round / 2) % NCORES;
      k = core * `GCR_FENCE_SLOTS + 1;
      salt = 7000 + round;
      what = $sformatf("%s fill, %s", superpage ? "superpage" : "set-array",
                       broadcast ? "broadcast" : "filter alone");
      if (superpage) begin
        r.dom = d;
        r.kind = KIND_S;
        r.vmid = 0;
        r.size = SIZE_2M;
        r.base = VPN_W'(mix64(64'(salt))) & 47'h0f_ffff_ffff & ~low_mask(SIZE_2M);
        regions.push_back(r);
        c = make_ctx(r.base | VPN_W'(round + 3), KIND_S, 1, 0, d, 1'b0);
      end else begin
        c = make_ctx(page_at(round % BANKS, (3 * round) % SETS, KIND_S, 0, d, salt), KIND_S, 1, 0, d,
                     1'b0);
      end
      index_of(c[`GCR_CTX_VPN], KIND_S, 0, d, tb_key_gen[d], bank, set);
      f = make_filter(0, c, 1'b1, 1'b0, 1'b0, 1'b0);
      // the first slot of the core runs a fence that does not cover the page
      start_fence_in(k - 1, make_filter(0, other, 1'b0, 1'b0, 1'b0, 1'b1), 1000, 1'b0);
      hold_walks = 1'b1;
      send(20, c, 1'b0, 1'b0);
      step(20);
      sweep_set_cyc[bank] = -1;
      sweep_offer_cyc = -1;
      sweep_sp_cyc = -1;
      if (lead < 0) begin
        on = cyc;
        start_fence_in(k, f, 1000, broadcast);
        step(-lead);
        void'(release_walk(-1));
        hold_walks = 1'b0;
      end else begin
        void'(release_walk(-1));
        hold_walks = 1'b0;
        step(lead);
        on = cyc;
        start_fence_in(k, f, 1000, broadcast);
      end
      // the probe of the fence's set is offered from the cycle after its broadcast
      if (lead >= 0) step(1);
      fence_op(bank, set, NSLOTS'(1) << k);
      wait_source(20, 500);
      step(4);
      tb_active[k] = 1'b0;
      tb_active[k-1] = 1'b0;
      stage = on - sweep_s1_cyc[bank];
      if (stage >= 0 && stage < STAGES) stage_seen[broadcast][superpage][stage] = 1'b1;
      if (superpage) begin
        written = sweep_sp_cyc >= 0;
        last = broadcast ? sweep_sp_cyc : sweep_offer_cyc;
      end else begin
        written = sweep_set_cyc[bank] >= 0;
        last = sweep_set_cyc[bank];
      end
      $display("  %s: slot %0d on %0d cycles after s1, written %0b", what, k, stage, written);
      if (last >= on)
        fail($sformatf("%s: %s in cycle %0d, the filter of slot %0d was on from %0d", what,
                       (superpage && !broadcast) ? "offered" : "written", last, k, on));
      drain("slot sweep");
      if (broadcast) begin
        lookup_expect(21, c, 1'b1, $sformatf("%s: page after a fence on %0d cycles after s1",
                                             what, stage));
      end else begin
        // a page written before the filter turned on is removed before the next round
        start_fence_in(k, f, 2, 1'b1);
        fence_op(bank, set, NSLOTS'(1) << k);
        step(4);
        tb_active[k] = 1'b0;
      end
      drain("slot sweep lookup");
      if (superpage) regions.delete(regions.size() - 1);
    end
    // s1, s2 and s3 of the fill, and with the broadcast the cycle after s3, in which the array
    // writes a superpage
    for (int m = 0; m < 2; m++) begin
      for (int i = 0; i < 2; i++) begin
        for (int st = 0; st <= 2 + m; st++) begin
          if (!stage_seen[m][i][st])
            fail($sformatf("no %s fill met the filter%s in stage %0d",
                           i ? "superpage" : "set-array", m ? " and broadcast" : "", st));
        end
      end
    end
  endtask

  // 64 KiB pages

  // a page of a fresh 64 KiB region; for kind VS, fractured picks a first-stage leaf above
  // 64 KiB (1), of 64 KiB (0), or either (-1)
  function automatic ctx_t napot_page(input int kind, input int dom, input int vmid,
                                      input int salt, input int page, input int fractured);
    region_t r;
    ctx_t c;
    xres_t x;
    for (int i = 0; i < 1000; i++) begin
      r.dom = dom;
      r.kind = kind;
      r.vmid = (kind == KIND_S) ? 0 : vmid;
      r.size = SIZE_64K;
      r.base = VPN_W'(mix64(64'(salt * 7727 + i))) & 47'h0f_ffff_fff0;
      regions.push_back(r);
      c = make_ctx(r.base | VPN_W'(page), kind, 1, vmid, dom, 1'b0);
      x = page_table(c);
      if (fractured < 0 || (int'(x[`GCR_XRES_S1SIZE]) > SIZE_64K) == (fractured != 0)) return c;
      regions.delete(regions.size() - 1);
    end
    $fatal(1, "no 64 KiB region found for salt %0d", salt);
    return '0;
  endfunction

  // a 4 KiB page outside every region, with a first-stage leaf of its own size for kind VS
  function automatic ctx_t plain_page(input int kind, input int dom, input int vmid,
                                      input int salt);
    ctx_t c;
    xres_t x;
    for (int i = 0; i < 100000; i++) begin
      c = make_ctx(VPN_W'(mix64(64'(salt * 1000003 + i)) & 64'h0f_ffff_ffff), kind, 1, vmid, dom,
                   1'b0);
      x = page_table(c);
      if (x[`GCR_XRES_STATUS] == `GCR_ST_OK && x[`GCR_XRES_SIZE] == `GCR_SIZE_4K &&
          x[`GCR_XRES_S1SIZE] == `GCR_SIZE_4K)
        return c;
    end
    $fatal(1, "no 4 KiB page found for salt %0d", salt);
    return '0;
  endfunction

  // one lookup from a source, answered by a walk or a hit as expected
  task automatic lookup_expect(input int src, input ctx_t c, input bit walk, input string what);
    send(src, c, 1'b0, 1'b0);
    wait_source(src, 2000);
    if (ms_rsp[src][`GCR_L2RSP_RETRY] || ms_rsp[src][`GCR_L2RSP_WALK] != walk)
      fail($sformatf("%s: %s, expected a %s", what,
                     ms_rsp[src][`GCR_L2RSP_WALK] ? "walk" : "hit", walk ? "walk" : "hit"));
  endtask

  task automatic phase_napot();
    ctx_t cn[3][2], cp[3][2], c, cq;
    int kinds[3];
    int doms[2];
    int vmids[3];
    int k, bank, set, cleared, fenced;
    logic [F_W-1:0] f;
    xres_t x;
    $display("[%0d] 64 KiB pages: marked fills and hits, clears, probes and the fill check", cyc);
    kinds = '{KIND_S, KIND_VS, KIND_G};
    vmids = '{0, 3, 5};
    doms = '{dm(0), dm(1)};

    // a marked fill answers its own page only, and a hit returns the 64 KiB size
    for (int i = 0; i < 4; i++) begin
      int kind;
      kind = (i == 3) ? KIND_VS : kinds[i];
      c = napot_page(kind, doms[0], vmids[kind], 80 + i, 3 + i, (i == 3) ? 1 : 0);
      cq = c;
      cq[`GCR_CTX_VPN] = c[`GCR_CTX_VPN] ^ VPN_W'(8);
      lookup_expect(0, c, 1'b1, "first lookup of a 64 KiB page");
      drain("napot fill");
      lookup_expect(1, c, 1'b0, "second lookup of a 64 KiB page");
      x = ms_rsp[1][`GCR_L2RSP_XRES];
      if (x[`GCR_XRES_SIZE] != `GCR_SIZE_64K)
        fail($sformatf("hit on a marked entry of kind %0d returned size %0d", kind,
                       x[`GCR_XRES_SIZE]));
      if (i == 3 && x[`GCR_XRES_S1SIZE] != `GCR_SIZE_2M)
        fail($sformatf("fractured marked hit returned first-stage size %0d", x[`GCR_XRES_S1SIZE]));
      if (i < 3 && x[`GCR_XRES_S1SIZE] != `GCR_SIZE_64K)
        fail($sformatf("marked hit returned first-stage size %0d", x[`GCR_XRES_S1SIZE]));
      lookup_expect(2, cq, 1'b1, "another page of a cached 64 KiB page");
      drain("napot other page");
    end

    // one-cycle clears: an address fence of each type, with an address that covers no entry
    // and ASID and VMID filters that match none, clears the marked entries of its kind
    for (int i = 0; i < 3; i++) begin
      for (int d = 0; d < 2; d++) begin
        cn[i][d] = napot_page(kinds[i], doms[d], vmids[i], 100 + 2 * i + d, 5, 0);
        cp[i][d] = plain_page(kinds[i], doms[d], vmids[i], 110 + 2 * i + d);
      end
    end
    for (int ftype = 0; ftype < 4; ftype++) begin
      for (int donly = 0; donly < 2; donly++) begin
        for (int i = 0; i < 3; i++) begin
          for (int d = 0; d < 2; d++) begin
            send(4 * i + 2 * d, cn[i][d], 1'b0, 1'b0);
            send(4 * i + 2 * d + 1, cp[i][d], 1'b0, 1'b0);
          end
        end
        for (int s = 0; s < 12; s++) wait_source(s, 2000);
        drain("napot clear setup");
        for (int i = 0; i < 3; i++) begin
          for (int d = 0; d < 2; d++) begin
            lookup_expect(4 * i + 2 * d, cn[i][d], 1'b0, "marked entry before the fence");
            lookup_expect(4 * i + 2 * d + 1, cp[i][d], 1'b0, "plain entry before the fence");
          end
        end
        drain("napot clear resident");
        f = '0;
        f[`GCR_FENCE_TYPE] = 2'(ftype);
        f[`GCR_FENCE_AV] = 1'b1;
        f[`GCR_FENCE_VPN] = 47'h3f_0123_4560;
        f[`GCR_FENCE_ASV] = (ftype < 2);
        f[`GCR_FENCE_ASID] = (ftype < 2) ? 16'd7 : 16'd0;
        f[`GCR_FENCE_VMV] = (ftype != 0);
        f[`GCR_FENCE_VMID] = (ftype != 0) ? 14'd9 : 14'd0;
        f[`GCR_FENCE_DOM] = 4'(doms[0]);
        f[`GCR_FENCE_DONLY] = donly[0];
        cleared = n_napot_clear[napot_kind(ftype)];
        k = start_fence(f, 3, 1'b1);
        step(5);
        tb_active[k] = 1'b0;
        if (n_napot_clear[napot_kind(ftype)] == cleared)
          fail($sformatf("fence type %0d cleared no marked entry", ftype));
        for (int i = 0; i < 3; i++) begin
          for (int d = 0; d < 2; d++) begin
            bit reach, napot_gone, plain_gone;
            // the marked entries of the fence's kind in its reach, and every VS entry under
            // HFENCE.GVMA with an address
            reach = (d == 0) || (donly == 0);
            napot_gone = reach && (kinds[i] == napot_kind(ftype) ||
                                   (ftype >= 2 && kinds[i] == KIND_VS));
            plain_gone = reach && ftype >= 2 && kinds[i] == KIND_VS;
            lookup_expect(4 * i + 2 * d, cn[i][d], napot_gone,
                          $sformatf("marked entry of kind %0d domain %0d after fence type %0d%s",
                                    kinds[i], doms[d], ftype, donly ? " domain only" : ""));
            lookup_expect(4 * i + 2 * d + 1, cp[i][d], plain_gone,
                          $sformatf("plain entry of kind %0d domain %0d after fence type %0d%s",
                                    kinds[i], doms[d], ftype, donly ? " domain only" : ""));
          end
        end
        drain("napot clear");
      end
    end

    // a probe compares a marked entry under 64 KiB: a fence of another page of the range
    // clears it, and the same offset from a plain entry does not
    cleared = n_napot_mop_clear;
    c = cn[0][0];
    cq = cp[0][0];
    lookup_expect(0, c, 1'b0, "marked entry before the probe");
    lookup_expect(1, cq, 1'b0, "plain entry before the probe");
    drain("napot probe setup");
    f = '0;
    f[`GCR_FENCE_TYPE] = 2'd0;
    f[`GCR_FENCE_AV] = 1'b1;
    f[`GCR_FENCE_VPN] = c[`GCR_CTX_VPN] ^ VPN_W'(10);
    k = start_fence(f, 1000, 1'b0);
    index_of(c[`GCR_CTX_VPN], KIND_S, 0, field_dom(c), tb_key_gen[field_dom(c)], bank, set);
    fence_op(bank, set, NSLOTS'(1) << k);
    step(4);
    tb_filter[k][`GCR_FENCE_VPN] = cq[`GCR_CTX_VPN] ^ VPN_W'(10);
    index_of(cq[`GCR_CTX_VPN], KIND_S, 0, field_dom(cq), tb_key_gen[field_dom(cq)], bank, set);
    fence_op(bank, set, NSLOTS'(1) << k);
    step(4);
    tb_active[k] = 1'b0;
    if (n_napot_mop_clear == cleared) fail("probe did not clear the marked entry");
    lookup_expect(2, c, 1'b1, "marked entry after a probe of its 64 KiB page");
    lookup_expect(3, cq, 1'b0, "plain entry after a probe of another page");
    drain("napot probe");

    // a fill checked against a running fence of another page of its range is not written,
    // at the first stage and at the G stage, and a 4 KiB fill beside the same offset is
    for (int i = 0; i < 4; i++) begin
      bit napot;
      int kind;
      napot = (i < 2);
      kind = (i % 2 == 0) ? KIND_S : KIND_G;
      c = napot ? napot_page(kind, doms[0], vmids[kind], 130 + i, 6, 0) :
                  plain_page(kind, doms[0], vmids[kind], 140 + i);
      f = '0;
      f[`GCR_FENCE_TYPE] = (kind == KIND_S) ? 2'd0 : 2'd2;
      f[`GCR_FENCE_AV] = 1'b1;
      f[`GCR_FENCE_VPN] = c[`GCR_CTX_VPN] ^ VPN_W'(3);
      f[`GCR_FENCE_VMV] = (kind == KIND_G);
      f[`GCR_FENCE_VMID] = (kind == KIND_G) ? 14'(vmids[kind]) : 14'd0;
      f[`GCR_FENCE_DOM] = 4'(doms[0]);
      hold_walks = 1'b1;
      send(4, c, 1'b0, 1'b0);
      step(20);
      fenced = n_fill_fenced;
      k = start_fence(f, 1000, 1'b0);
      step(1);
      void'(release_walk(-1));
      hold_walks = 1'b0;
      wait_source(4, 2000);
      if ((n_fill_fenced != fenced) != napot)
        fail($sformatf("%s fill of kind %0d %s by a fence of another page of its 64 KiB range",
                       napot ? "64 KiB" : "4 KiB", kind, napot ? "written" : "dropped"));
      tb_active[k] = 1'b0;
      drain("napot fill check");
      lookup_expect(5, c, napot, "page filled while a fence of its range ran");
      drain("napot fill check lookup");
    end

    regions.delete();
  endtask

  // release 1.2: private walks, update retries, leaves with A clear, newest fill wins

  function automatic bit rsp_retried(input rsp_t rsp);
    xres_t x;
    x = rsp[`GCR_L2RSP_XRES];
    return x[`GCR_XRES_URETRY];
  endfunction

  task automatic release_all();
    while (release_walk(-1)) begin
    end
  endtask

  task automatic expect_walks(input int since, input int count, input string what);
    if (n_walk - since != count)
      fail($sformatf("%s: %0d walks, expected %0d", what, n_walk - since, count));
  endtask

  task automatic expect_answered_by_walk(input int src, input string what);
    if (ms_rsp[src][`GCR_L2RSP_RETRY] || !ms_rsp[src][`GCR_L2RSP_WALK])
      fail($sformatf("%s: source %0d not answered by a walk", what, src));
  endtask

  // the miss entries of a bank that are queued or walking, as the table holds them
  function automatic int live_entries(input int b);
    logic [MISS_ENTRIES-1:0] busy;
    case (b)
      0: busy = dut.g_bank[0].u_bank.mt_queued | dut.g_bank[0].u_bank.mt_walking;
      1: busy = dut.g_bank[1].u_bank.mt_queued | dut.g_bank[1].u_bank.mt_walking;
      2: busy = dut.g_bank[2].u_bank.mt_queued | dut.g_bank[2].u_bank.mt_walking;
      default: busy = dut.g_bank[3].u_bank.mt_queued | dut.g_bank[3].u_bank.mt_walking;
    endcase
    return $countones(busy);
  endfunction

  task automatic phase_private();
    ctx_t cx;
    int walks, joins, b, d;
    $display("[%0d] private misses: never joined, never joining", cyc);
    if (WAITERS < 12) begin
      $display("  not reachable: %0d sources", WAITERS);
      return;
    end
    b = 1;
    d = dm(1);
    walk_min = 1;
    walk_max = 20;

    // an ordinary miss, a private miss of its page a cycle later and a second ordinary miss:
    // the private one walks alone and the second ordinary one joins the first
    cx = make_ctx(page_at(b, 9, KIND_S, 0, d, 1100), KIND_S, 1, 0, d, 1'b0);
    hold_walks = 1'b1;
    walks = n_walk;
    joins = n_join;
    send_private(0, cx, 1'b0, 1'b0, 1'b0);
    step(1);
    send_private(1, cx, 1'b0, 1'b1, 1'b1);
    step(1);
    send_private(2, cx, 1'b0, 1'b0, 1'b0);
    step(30);
    if (live_entries(b) != 2) fail($sformatf("private beside ordinary: %0d live entries", live_entries(b)));
    if (n_join - joins != 1) fail("second ordinary miss did not join the first");
    release_all();
    hold_walks = 1'b0;
    for (int s = 0; s < 3; s++) wait_source(s, 400);
    for (int s = 0; s < 3; s++) expect_answered_by_walk(s, "private beside ordinary");
    expect_walks(walks, 2, "private beside ordinary");
    drain("private beside ordinary");

    // in one arbiter cycle: a private miss, then an ordinary miss and a second ordinary miss
    // of the same page, which the bank takes in consecutive cycles; the first ordinary miss
    // does not join the private allocation that is a cycle ahead of it
    cx = make_ctx(page_at(b, 10, KIND_S, 0, d, 1110), KIND_S, 1, 0, d, 1'b0);
    hold_walks = 1'b1;
    walks = n_walk;
    send_private(3, cx, 1'b0, 1'b0, 1'b1);
    send_private(4, cx, 1'b0, 1'b0, 1'b0);
    send_private(5, cx, 1'b0, 1'b0, 1'b0);
    step(30);
    if (live_entries(b) != 2) fail($sformatf("ordinary after private: %0d live entries", live_entries(b)));
    release_all();
    hold_walks = 1'b0;
    for (int s = 3; s < 6; s++) wait_source(s, 400);
    for (int s = 3; s < 6; s++) expect_answered_by_walk(s, "ordinary after private");
    expect_walks(walks, 2, "ordinary after private");
    drain("ordinary after private");

    // two private misses of one page in one cycle, and an ordinary one: three walks
    cx = make_ctx(page_at(b, 11, KIND_VS, 3, d, 1120), KIND_VS, 1, 3, d, 1'b0);
    hold_walks = 1'b1;
    walks = n_walk;
    send_private(6, cx, 1'b0, 1'b1, 1'b1);
    send_private(7, cx, 1'b0, 1'b1, 1'b1);
    send_private(8, cx, 1'b0, 1'b0, 1'b0);
    step(30);
    if (live_entries(b) != 3) fail($sformatf("two private misses: %0d live entries", live_entries(b)));
    release_all();
    hold_walks = 1'b0;
    for (int s = 6; s < 9; s++) wait_source(s, 400);
    for (int s = 6; s < 9; s++) expect_answered_by_walk(s, "two private misses");
    expect_walks(walks, 3, "two private misses");
    drain("two private misses");

    // a private request takes an L2 hit, a forced one never does
    walks = n_walk;
    lookup_expect(9, cx, 1'b0, "private request of a cached page");
    send(10, cx, 1'b1, 1'b0);
    wait_source(10, 400);
    expect_answered_by_walk(10, "forced request of a cached page");
    expect_walks(walks, 1, "private hit and forced walk");
    drain("private hit");
  endtask

  // a private walk that gives up its update fills nothing, frees its entry and answers its
  // one waiter with the result as given
  task automatic phase_update_retry();
    ctx_t cx, cs;
    region_t r;
    int writes, sp_writes, walks, b, d;
    $display("[%0d] update retry of a private walk", cyc);
    b = 2;
    d = dm(2);
    uretry_pct = 100;
    cx = make_ctx(page_at(b, 12, KIND_S, 0, d, 1200), KIND_S, 1, 0, d, 1'b0);
    writes = n_set_write;
    walks = n_walk;
    hold_walks = 1'b1;
    send_private(0, cx, 1'b0, 1'b1, 1'b1);
    send_private(1, cx, 1'b0, 1'b0, 1'b0);
    step(30);
    if (live_entries(b) != 2) fail("private walk joined by an ordinary miss");
    release_all();
    hold_walks = 1'b0;
    wait_source(0, 400);
    wait_source(1, 400);
    expect_walks(walks, 2, "update retry beside an ordinary walk");
    if (!ms_rsp[0][`GCR_L2RSP_WALK] || !rsp_retried(ms_rsp[0]))
      fail("private walk answered without its retry");
    if (rsp_retried(ms_rsp[1])) fail("ordinary walk answered with a retry");
    drain("update retry");
    if (live_entries(b) != 0) fail("retried walk left its entry live");
    // only the ordinary walk was filled, so a forced request walks again and retries again
    if (n_set_write != writes + 1) fail("retried walk written into the set array");
    send(2, cx, 1'b1, 1'b0);
    wait_source(2, 400);
    if (!rsp_retried(ms_rsp[2])) fail("forced walk answered without its retry");
    drain("update retry forced");
    flush_domain(16'd1 << d);

    // a superpage result of a retried walk is not written either
    r.dom = d;
    r.kind = KIND_S;
    r.vmid = 0;
    r.size = SIZE_2M;
    r.base = VPN_W'(mix64(64'd1234)) & ~low_mask(SIZE_2M);
    regions.push_back(r);
    cs = make_ctx(r.base | VPN_W'(7), KIND_S, 1, 0, d, 1'b0);
    sp_writes = n_sp_write;
    send_private(3, cs, 1'b0, 1'b1, 1'b1);
    wait_source(3, 400);
    drain("update retry superpage");
    if (n_sp_write != sp_writes) fail("retried walk written into the superpage array");
    uretry_pct = 0;
    lookup_expect(4, cs, 1'b1, "superpage after a retried walk");
    drain("update retry superpage lookup");
    regions.delete(regions.size() - 1);
    flush_domain(16'd1 << d);
  endtask

  // a leaf with A clear at a stage of the result is answered to every waiter and filled
  // nowhere
  task automatic phase_a_clear();
    ctx_t cx;
    region_t r;
    int writes, sp_writes, walks, b, d, kind, vmid;
    $display("[%0d] results with A clear", cyc);
    b = 3;
    d = dm(3);
    for (int i = 0; i < 5; i++) begin
      // first stage of S and VS, G stage of VS and G, and a 2 MiB page of kind S
      kind = (i == 0 || i == 4) ? KIND_S : ((i == 1 || i == 2) ? KIND_VS : KIND_G);
      vmid = (kind == KIND_S) ? 0 : 5;
      if (i == 4) begin
        r.dom = d;
        r.kind = KIND_S;
        r.vmid = 0;
        r.size = SIZE_2M;
        r.base = VPN_W'(mix64(64'd4321)) & ~low_mask(SIZE_2M);
        regions.push_back(r);
        cx = make_ctx(r.base | VPN_W'(9), KIND_S, 1, 0, d, 1'b0);
      end else begin
        cx = make_ctx(page_at(b, 13 + i, kind, vmid, d, 1300 + i), kind, 1, vmid, d, 1'b0);
      end
      if (i == 2 || i == 3) aclear_gstage.push_back(cx[`GCR_CTX_VPN]);
      else aclear_first.push_back(cx[`GCR_CTX_VPN]);
      writes = n_set_write;
      sp_writes = n_sp_write;
      walks = n_walk;
      hold_walks = 1'b1;
      for (int s = 0; s < 3; s++) begin
        send(s, cx, 1'b0, 1'b0);
        step(1);
      end
      step(30);
      release_all();
      hold_walks = 1'b0;
      for (int s = 0; s < 3; s++) wait_source(s, 400);
      for (int s = 0; s < 3; s++) expect_answered_by_walk(s, "result with A clear");
      expect_walks(walks, 1, "result with A clear");
      drain("a clear");
      if (n_set_write != writes || n_sp_write != sp_writes)
        fail($sformatf("result %0d with A clear was filled", i));
      lookup_expect(3, cx, 1'b1, "page whose leaf has A clear");
      drain("a clear lookup");
      aclear_first.delete();
      aclear_gstage.delete();
      if (i == 4) regions.delete(regions.size() - 1);
    end
    flush_domain(16'd1 << d);
  endtask

  // a first-stage leaf of kind S that has D clear as the tables stand
  function automatic bit clean_leaf(input ctx_t c);
    xres_t x;
    logic [6:0] p;
    x = page_table(c);
    p = x[`GCR_XRES_S1PERM];
    return x[`GCR_XRES_STATUS] == `GCR_ST_OK && !p[`GCR_S1_D];
  endfunction

  // the set array: a fill with D set overwrites the entry with D clear in place, for a 4 KiB
  // and for a marked 64 KiB entry
  task automatic phase_in_place();
    ctx_t cx;
    int placed, napot_placed, d;
    $display("[%0d] newest fill wins in the set array", cyc);
    d = dm(1);
    for (int i = 0; i < 2; i++) begin
      if (i == 0) begin
        for (int salt = 1400; salt < 1500; salt++) begin
          cx = make_ctx(page_at(0, 14, KIND_S, 0, d, salt), KIND_S, 1, 0, d, 1'b0);
          if (clean_leaf(cx)) break;
        end
      end else begin
        for (int salt = 1500; salt < 1600; salt++) begin
          cx = napot_page(KIND_S, d, 0, salt, 9, 0);
          if (clean_leaf(cx)) break;
          regions.delete(regions.size() - 1);
        end
      end
      if (!clean_leaf(cx)) $fatal(1, "no leaf with D clear found");
      lookup_expect(0, cx, 1'b1, "first lookup of a page with D clear");
      drain("in place fill");
      lookup_expect(1, cx, 1'b0, "page with D clear cached");
      drain("in place hit");
      // an update sets D, and the forced walk of the store brings the new leaf
      dirty_pages.push_back(cx[`GCR_CTX_VPN]);
      placed = n_in_place;
      napot_placed = n_in_place_napot;
      send(2, cx, 1'b1, 1'b0);
      wait_source(2, 400);
      expect_answered_by_walk(2, "forced walk after the update");
      drain("in place overwrite");
      if (n_in_place != placed + 1) fail($sformatf("fill %0d did not overwrite its page in place", i));
      if (i == 1 && n_in_place_napot != napot_placed + 1) fail("marked entry not overwritten in place");
      // the next lookup hits the leaf with D set, which the page table now gives
      lookup_expect(3, cx, 1'b0, "page after the in-place fill");
      drain("in place lookup");
      dirty_pages.delete();
      if (i == 1) regions.delete(regions.size() - 1);
    end
    flush_domain(16'd1 << d);
  endtask

  // the superpage array: a fill replaces a larger, an equal and a smaller entry of its
  // domain that it overlaps
  // release 1.3: a walk serves one whole context, and a fence detaches the work in flight of
  // the contexts it matches, which answers its own waiters and fills nothing
  task automatic phase_detach();
    ctx_t c, c2, cm, cr, cg;
    int d, k, joins, allocs, src, queued_before;
    $display("[%0d] whole-context miss match and detached work", cyc);
    d = dm(1);

    // same page, ASID and VMID under another first-stage mode, root or G-stage mode
    c = plain_page(KIND_VS, d, 3, 71);
    cm = c;
    cm[`GCR_CTX_S1MODE] = `GCR_MODE_SV57;
    cr = c;
    cr[`GCR_CTX_S1PPN] = c[`GCR_CTX_S1PPN] ^ 44'd1;
    cg = c;
    cg[`GCR_CTX_GMODE] = `GCR_MODE_SV57;
    joins = n_join;
    allocs = n_alloc;
    hold_walks = 1'b1;
    send(0, c, 1'b0, 1'b0);
    send(1, cm, 1'b0, 1'b0);
    send(2, cr, 1'b0, 1'b0);
    send(3, cg, 1'b0, 1'b0);
    send(4, c, 1'b0, 1'b0);
    step(40);
    if (n_alloc - allocs != 4 || n_join - joins != 1)
      fail($sformatf("contexts apart in mode or root: %0d allocations %0d joins, not 4 and 1",
                     n_alloc - allocs, n_join - joins));
    drain("whole context");

    // a queued entry detached by a fence: a later miss walks on its own, and only the later
    // walk fills
    hold_walks = 1'b1;
    for (int w = 0; w < NWALKERS; w++) send(w, plain_page(KIND_G, d, 5, 80 + w), 1'b0, 1'b0);
    step(30);
    src = NWALKERS;
    c = plain_page(KIND_S, d, 0, 72);
    send(src, c, 1'b0, 1'b0);
    step(20);
    queued_before = n_detach_queued;
    k = start_fence(make_filter(0, c, 1'b0, 1'b1, 1'b0, 1'b0), 1, 1'b1);
    step(2);
    tb_active[k] = 1'b0;
    if (n_detach_queued == queued_before) fail("fence left the queued entry attached");
    joins = n_join;
    send(src + 1, c, 1'b0, 1'b0);
    step(20);
    if (n_join != joins) fail("a miss after the fence joined the detached entry");
    drain("detached queued entry");
    if (!ms_rsp[src][`GCR_L2RSP_DETACH] || !ms_rsp[src][`GCR_L2RSP_WALK])
      fail("detached entry answered without its mark");
    if (ms_rsp[src+1][`GCR_L2RSP_DETACH]) fail("miss after the fence answered as detached");
    send(src + 2, c, 1'b0, 1'b0);
    wait_source(src + 2, 500);
    if (ms_rsp[src+2][`GCR_L2RSP_WALK]) fail("page of the later walk was not filled");
    drain("detached queued entry hit");

    // a lookup in s1, s2 or s3 when the broadcast comes, or just past s3
    for (int offset = -1; offset < 3; offset++) begin
      c = plain_page(KIND_S, d, 0, 90 + offset);
      send(0, c, 1'b0, 1'b0);
      if (offset < 0) begin
        k = start_fence(make_filter(0, c, 1'b1, 1'b1, 1'b0, 1'b0), 1, 1'b1);
      end else begin
        while (ms_state[0] != M_FLIGHT) step(1);
        step(offset);
        k = start_fence(make_filter(0, c, 1'b1, 1'b1, 1'b0, 1'b0), 1, 1'b1);
      end
      step(1);
      tb_active[k] = 1'b0;
      wait_source(0, 500);
      drain("lookup detached in the pipeline");
    end
    if (n_detach_s1 == 0 || n_detach_pipe == 0 || n_detach_s3 == 0)
      fail($sformatf("lookups detached in s1 %0d s2 %0d s3 %0d", n_detach_s1, n_detach_pipe,
                     n_detach_s3));

    // A lookup held at the bank input when the broadcast comes issues detached: its walk
    // answers it marked and fills nothing, so the next lookup of the page walks again.
    c = plain_page(KIND_S, d, 0, 95);
    queued_before = n_detach_input;
    lookup_block = 1'b1;
    send(0, c, 1'b0, 1'b0);
    while (ms_state[0] != M_INREG) step(1);
    step(2);
    k = start_fence(make_filter(0, c, 1'b1, 1'b1, 1'b0, 1'b0), 1, 1'b1);
    step(3);
    tb_active[k] = 1'b0;
    lookup_block = 1'b0;
    wait_source(0, 500);
    drain("lookup detached at the bank input");
    if (n_detach_input == queued_before) fail("fence left the lookup at the bank input attached");
    if (!ms_rsp[0][`GCR_L2RSP_DETACH]) fail("lookup detached at the bank input answered unmarked");
    send(1, c, 1'b0, 1'b0);
    wait_source(1, 500);
    if (!ms_rsp[1][`GCR_L2RSP_WALK]) fail("walk of a lookup detached at the bank input was filled");
    drain("page of a lookup detached at the bank input");

    // a re-send of a detached mshr neither hits nor joins, and its walk fills nothing
    c = plain_page(KIND_S, d, 0, 100);
    send(0, c, 1'b0, 1'b0);
    wait_source(0, 500);
    send(1, c, 1'b0, 1'b0);
    wait_source(1, 500);
    if (ms_rsp[1][`GCR_L2RSP_WALK]) fail("page not cached before the re-send");
    send_resend(2, c);
    wait_source(2, 500);
    if (!ms_rsp[2][`GCR_L2RSP_WALK] || !ms_rsp[2][`GCR_L2RSP_DETACH])
      fail("re-send hit or came back unmarked");
    c2 = plain_page(KIND_S, d, 0, 101);
    joins = n_join;
    allocs = n_alloc;
    hold_walks = 1'b1;
    send(0, c2, 1'b0, 1'b0);
    step(10);
    send_resend(1, c2);
    step(10);
    send(2, c2, 1'b0, 1'b0);
    step(10);
    if (n_join - joins != 1 || n_alloc - allocs != 2)
      fail($sformatf("re-send beside a walk: %0d allocations %0d joins, not 2 and 1",
                     n_alloc - allocs, n_join - joins));
    drain("re-send");
    if (!ms_rsp[1][`GCR_L2RSP_DETACH] || ms_rsp[0][`GCR_L2RSP_DETACH] ||
        ms_rsp[2][`GCR_L2RSP_DETACH])
      fail("re-send and its neighbours marked wrongly");

    // a detached walk result answers its waiter and fills nothing
    c = plain_page(KIND_S, d, 0, 102);
    wres_detach_pct = 100;
    send(0, c, 1'b0, 1'b0);
    wait_source(0, 500);
    wres_detach_pct = 0;
    if (!ms_rsp[0][`GCR_L2RSP_DETACH]) fail("detached walk result answered unmarked");
    send(1, c, 1'b0, 1'b0);
    wait_source(1, 500);
    if (!ms_rsp[1][`GCR_L2RSP_WALK]) fail("a detached walk result was filled");
    drain("detached walk result");
  endtask

  task automatic phase_sp_newest();
    region_t big, part;
    ctx_t inner, outer;
    int replaced[3];
    int d;
    $display("[%0d] newest fill wins in the superpage array", cyc);
    d = dm(2);
    for (int i = 0; i < 3; i++) replaced[i] = n_sp_replace[i];
    big.dom = d;
    big.kind = KIND_S;
    big.vmid = 0;
    big.size = SIZE_1G;
    // a 1 GiB leaf with D clear, which the last case updates
    for (int salt = 0; salt < 100; salt++) begin
      big.base = VPN_W'(mix64(64'(777 + salt))) & ~low_mask(SIZE_1G);
      regions.push_back(big);
      outer = make_ctx(big.base | 47'h3_0011, KIND_S, 1, 0, d, 1'b0);
      if (clean_leaf(outer)) break;
      regions.delete(regions.size() - 1);
    end
    if (!clean_leaf(outer)) $fatal(1, "no 1 GiB leaf with D clear found");
    inner = make_ctx(big.base | 47'h0_0605, KIND_S, 1, 0, d, 1'b0);
    lookup_expect(0, outer, 1'b1, "first lookup of a 1 GiB page");
    drain("sp newest 1g");
    lookup_expect(1, inner, 1'b0, "another page of the cached 1 GiB page");
    drain("sp newest 1g hit");

    // the tables map a 2 MiB page inside it now; its forced walk replaces the 1 GiB entry
    part = big;
    part.size = SIZE_2M;
    part.base = inner[`GCR_CTX_VPN] & ~low_mask(SIZE_2M);
    regions.push_back(part);
    send(2, inner, 1'b1, 1'b0);
    wait_source(2, 400);
    drain("sp newest 2m fill");
    if (n_sp_replace[0] != replaced[0] + 1) fail("2 MiB fill did not replace the 1 GiB entry");
    lookup_expect(3, inner, 1'b0, "page of the new 2 MiB entry");
    lookup_expect(4, outer, 1'b1, "page of the replaced 1 GiB entry");
    drain("sp newest outer walk");
    if (n_sp_replace[2] != replaced[2] + 1) fail("1 GiB fill did not replace the 2 MiB entry");
    lookup_expect(5, outer, 1'b0, "page of the 1 GiB entry filled again");
    drain("sp newest outer hit");
    regions.delete(regions.size() - 1);
    flush_domain(16'd1 << d);

    // an equal one, with D set by an update
    lookup_expect(6, outer, 1'b1, "1 GiB page with D clear");
    drain("sp newest equal fill");
    dirty_pages.push_back(outer[`GCR_CTX_VPN]);
    send(7, outer, 1'b1, 1'b0);
    wait_source(7, 400);
    drain("sp newest equal forced");
    if (n_sp_replace[1] != replaced[1] + 1) fail("fill did not replace the entry of its own size");
    lookup_expect(8, inner, 1'b0, "1 GiB page after the update");
    drain("sp newest equal hit");
    dirty_pages.delete();
    regions.delete(regions.size() - 1);
    flush_domain(16'd1 << d);
  endtask

  // lookup-starvation hold

  task automatic wait_rise(input int b);
    int start;
    start = cyc;
    while (sv_rise[b] < 0 && cyc - start < STARVE_CYCLES + 40) step(1);
  endtask

  task automatic wait_enter(input int b);
    int start;
    start = cyc;
    while (sv_enter[b] < 0 && cyc - start < 40) step(1);
    step(3);
  endtask

  // The hold rises 2S cycles after the wait began, which is the first counted cycle, and
  // falls in the cycle after the entry, which comes in the first cycle with no op offered
  // and no lookups held, since the output queue has room.
  function automatic void expect_hold(input int b, input int since, input string what);
    if (sv_rise[b] < 0) begin
      fail($sformatf("%s: bank %0d hold never rose, wait from cycle %0d", what, b, since));
      return;
    end
    if (sv_rise_first[b] != since || sv_rise[b] != since + STARVE_CYCLES)
      fail($sformatf("%s: bank %0d hold rose in cycle %0d, first counted cycle %0d, expected %0d and %0d",
                     what, b, sv_rise[b], sv_rise_first[b], since + STARVE_CYCLES, since));
    if (sv_enter[b] < 0 || sv_enter[b] != sv_offer_last[b] + 1)
      fail($sformatf("%s: bank %0d entered s1 in cycle %0d, last op offered in cycle %0d", what, b,
                     sv_enter[b], sv_offer_last[b]));
    if (sv_fall[b] != sv_enter[b] + 1)
      fail($sformatf("%s: bank %0d hold fell in cycle %0d, entry in cycle %0d", what, b,
                     sv_fall[b], sv_enter[b]));
    $display("  %s: bank %0d waited from cycle %0d, hold from %0d to %0d, entry in %0d%s", what, b,
             sv_rise_first[b], sv_rise[b], sv_fall[b] - 1, sv_enter[b],
             sv_enter_walker[b] >= 0 ? $sformatf(" from walker %0d", sv_enter_walker[b]) : "");
  endfunction

  task automatic phase_starve();
    ctx_t c;
    int b, other, k, n, since;
    bit seen[NWALKERS];
    $display("[%0d] lookup-starvation hold behind an unbroken op stream", cyc);
    b = 2 % BANKS;
    other = (b + 1) % BANKS;

    // the ops scan for a domain that none of the pages below is in, so they clear nothing
    c = make_ctx(page_at(b, 0, KIND_S, 0, dm(1), 1300), KIND_S, 1, 0, dm(1), 1'b0);
    k = start_fence(make_filter(0, c, 1'b0, 1'b0, 1'b0, 1'b1), 1000000, 1'b0);
    stream_slots = NSLOTS'(1) << k;

    // one held walk on every walker, each result released alone into the stream
    n = NWALKERS < MISS_ENTRIES ? NWALKERS : MISS_ENTRIES;
    hold_walks = 1'b1;
    for (int i = 0; i < n; i++)
      send(i, make_ctx(page_at(b, 4 + i, KIND_S, 0, dm(0), 1310 + i), KIND_S, 1, 0, dm(0), 1'b0),
           1'b0, 1'b0);
    step(40);
    for (int w = 0; w < NWALKERS; w++) seen[w] = 1'b0;
    for (int i = 0; i < n; i++) begin
      starve_clear(b);
      stream_on[b] = 1'b1;
      step(8);
      since = cyc;
      if (!release_walk(b)) begin
        fail("no held walk of the bank to release");
        break;
      end
      wait_rise(b);
      step(20);
      stream_on[b] = 1'b0;
      wait_enter(b);
      expect_hold(b, since, "walk result");
      if (sv_enter_walker[b] >= 0) seen[sv_enter_walker[b]] = 1'b1;
    end
    hold_walks = 1'b0;
    for (int w = 0; w < n; w++) if (!seen[w]) fail($sformatf("walker %0d result never waited", w));
    drain("walk results behind ops");

    // a lookup at the bank input
    starve_clear(b);
    stream_on[b] = 1'b1;
    step(8);
    since = cyc;
    send(0, make_ctx(page_at(b, 30, KIND_S, 0, dm(0), 1330), KIND_S, 1, 0, dm(0), 1'b0), 1'b0,
         1'b0);
    wait_rise(b);
    step(20);
    stream_on[b] = 1'b0;
    wait_enter(b);
    expect_hold(b, since, "lookup");
    if (sv_enter_walker[b] != -1) fail("lookup case: a walk result entered instead");
    wait_source(0, 500);
    drain("lookup behind ops");

    // a lookup held while probes are still to be placed, with no op offered
    starve_clear(b);
    lookup_block = 1'b1;
    step(8);
    since = cyc;
    send(0, make_ctx(page_at(b, 31, KIND_S, 0, dm(0), 1331), KIND_S, 1, 0, dm(0), 1'b0), 1'b0,
         1'b0);
    wait_rise(b);
    step(20);
    lookup_block = 1'b0;
    wait_enter(b);
    expect_hold(b, since, "lookup behind the probe hold");
    wait_source(0, 500);
    drain("lookup behind the probe hold");

    // A walk result for another bank, which has ops of its own, raises that bank's hold and
    // not the hold of the bank beside it.
    hold_walks = 1'b1;
    send(0, make_ctx(page_at(other, 9, KIND_S, 0, dm(0), 1341), KIND_S, 1, 0, dm(0), 1'b0), 1'b0,
         1'b0);
    step(30);
    starve_clear(b);
    starve_clear(other);
    stream_on[b] = 1'b1;
    stream_on[other] = 1'b1;
    step(8);
    since = cyc;
    if (!release_walk(other)) fail("no held walk of the other bank to release");
    wait_rise(other);
    step(20);
    stream_on[b] = 1'b0;
    stream_on[other] = 1'b0;
    wait_enter(other);
    expect_hold(other, since, "walk result for its own bank");
    if (sv_rise[b] >= 0)
      fail($sformatf("walk result for bank %0d raised the hold of bank %0d in cycle %0d", other, b,
                     sv_rise[b]));
    hold_walks = 1'b0;
    wait_source(0, 500);
    drain("walk result for another bank");
    tb_active[k] = 1'b0;
    step(2);
  endtask

  // random phases

  task automatic random_phase(input string name, input int cycles, input int page_count,
                              input int with_flush, input int with_reset);
    $display("[%0d] random: %s", cyc, name);
    mix_pages.delete();
    recent.delete();
    for (int i = 0; i < page_count; i++)
      mix_pages.push_back(VPN_W'(mix64(64'(i * 7 + 99)) & 64'hff_ffff) | (VPN_W'(i & 1) << 44));
    random_mode = 1'b1;
    for (int t = 0; t < cycles; t++) begin
      step(1);
      if (with_flush && chance(1)) begin
        int d;
        d = mix_domains[rnd(mix_domains.size())];
        case (rnd(
            4
        ))
          0: rekey(d);
          1: begin
            logic [15:0] m;
            m = 16'(rnd(1 << L2_WAYS));
            if (chance(20)) m = '0;
            set_mask(d, m);
            flush_domain(16'd1 << d);
          end
          2: flush_domain(16'd1 << d);
          default: if (!key_valid[d]) key_valid[d] = 1'b1;
        endcase
      end
      if (with_reset && t == cycles / 2) begin
        $display("[%0d] reset in mid-traffic", cyc);
        n_reset++;
        rst = 1'b1;
        random_mode = 1'b0;
        for (int s = 0; s < WAITERS; s++) ms_state[s] = M_IDLE;
        for (int b = 0; b < BANKS; b++) inreg_v[b] = 1'b0;
        step(3);
        // an access waits for the first cycle after reset
        send(0, random_ctx(), 1'b0, 1'b0);
        step(1);
        rst = 1'b0;
        step(1);
        if (ms_state[0] != M_FLIGHT || ms_accept[0] != cyc - 1)
          fail("request was not taken in the first cycle after the reset");
        random_mode = 1'b1;
      end
    end
    drain(name);
  endtask

  // plru touch in a way-mask write: a hit of domain a reaches s3 in the cycle that
  // shrinks its mask from all ways to ways disjoint from domain b. The touch must use
  // the new mask, so b's victims in set y stay those of set x, where a does the same
  // fills but has no hit at the write.
  task automatic phase_plru_mask_write();
    int b, dom_a, dom_b, half, set_x, set_y, first, waited;
    logic [VPN_W-1:0] bx[16], by[16], ax, ay;
    logic [15:0] low, high, all;
    $display("[%0d] plru touch in the cycle of a way-mask write", cyc);
    random_mode = 1'b0;
    b = 0;
    dom_a = 6 % NDOMAINS;
    dom_b = 7 % NDOMAINS;
    if (dom_a == dom_b) dom_b = (dom_a + 1) % NDOMAINS;
    half  = L2_WAYS / 2;
    all   = (16'd1 << L2_WAYS) - 1;
    low   = 16'h5555 & all;
    high  = 16'haaaa & all;
    set_x = 6;
    set_y = 7;
    set_mask(dom_b, low);
    set_mask(dom_a, high);
    flush_domain(16'hffff);
    for (int i = 0; i < 16; i++) begin
      bx[i] = page_at(b, set_x, KIND_S, 0, dom_b, 700 + i);
      by[i] = page_at(b, set_y, KIND_S, 0, dom_b, 800 + i);
    end
    ax = page_at(b, set_x, KIND_S, 0, dom_a, 900);
    ay = page_at(b, set_y, KIND_S, 0, dom_a, 901);

    // domain b fills its ways of both sets
    for (int i = 0; i < half; i++) begin
      send(0, make_ctx(bx[i], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
      send(0, make_ctx(by[i], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
    end
    first = victim_log_way.size();

    for (int round = 0; round < 4; round++) begin
      // domain a shares every way and fills one page in each set
      set_mask(dom_a, all);
      flush_domain(16'd1 << dom_a);
      send(1, make_ctx(ax, KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
      wait_source(1, 300);
      send(1, make_ctx(ay, KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
      wait_source(1, 300);

      // domain b touches its first page, then pages further right, in both sets
      for (int rank = 0; rank < half; rank = (rank == 0) ? 2 : rank + 2) begin
        send(0, make_ctx(bx[(rank + round) % half], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
        wait_source(0, 300);
        send(0, make_ctx(by[(rank + round) % half], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
        wait_source(0, 300);
      end

      // domain a hits in set y, and its mask shrinks while that hit is in s3
      send(1, make_ctx(ay, KIND_S, 1, 0, dom_a, 1'b0), 1'b0, 1'b0);
      waited = 0;
      while (!dut.g_bank[0].u_bank.s3_lookup) begin
        step(1);
        waited++;
        if (waited > 300) $fatal(1, "plru mask write: the hit of domain a never reached s3");
      end
      set_mask(dom_a, high);
      flush_domain(16'd1 << dom_a);
      wait_source(1, 300);
      if (ms_rsp[1][`GCR_L2RSP_WALK]) fail("plru mask write: the lookup of domain a did not hit");

      // domain b fills a new page in both sets
      send(0, make_ctx(bx[half+round], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
      send(0, make_ctx(by[half+round], KIND_S, 1, 0, dom_b, 1'b0), 1'b0, 1'b0);
      wait_source(0, 300);
    end
    begin
      int wx[$], wy[$];
      for (int i = first; i < victim_log_way.size(); i++) begin
        if (victim_log_bank[i] == b && victim_log_set[i] == set_x) wx.push_back(victim_log_way[i]);
        if (victim_log_bank[i] == b && victim_log_set[i] == set_y && low[victim_log_way[i]])
          wy.push_back(victim_log_way[i]);
      end
      if (wx.size() == 0) fail("plru mask write: no plru victims seen");
      if (wx.size() != wy.size()) fail("plru mask write: victim counts differ");
      for (int i = 0; i < wx.size() && i < wy.size(); i++)
      if (wx[i] != wy[i])
        fail($sformatf(
             "plru mask write: victim %0d is way %0d in set x, %0d in set y", i, wx[i], wy[i]));
      $display("  %0d victims compared", wx.size());
    end
    drain("plru mask write");
    set_mask(dom_a, 16'hffff);
    set_mask(dom_b, 16'hffff);
    flush_domain((16'd1 << dom_a) | (16'd1 << dom_b));
  endtask

  // main

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = mix64(64'(seed) ^ 64'h6c62_7472);
    for (int s = 0; s < WAITERS; s++) begin
      ms_state[s] = M_IDLE;
      ms_next[s]  = 0;
      ms_hold[s]  = 0;
      ms_bank[s]  = 0;
      ms_req[s]   = '0;
    end
    for (int w = 0; w < NWALKERS; w++) begin
      wk_state[w] = W_IDLE;
      wk_due[w]   = 0;
    end
    for (int d = 0; d < 16; d++) tb_key_gen[d] = 0;
    for (int b = 0; b < BANKS; b++) inreg_v[b] = 1'b0;
    s_req_valid = '0;
    s_req = '0;
    m_out_taken = '0;
    m_walk_ready = '0;
    s_wres_valid = '0;
    s_wres = '0;
    key_valid = '1;
    key_gen = '0;
    way_mask = '1;
    flush_domain_valid = 1'b0;
    flush_domains = '0;
    flush_fence_valid = 1'b0;
    flush_fence = '0;
    lookup_block = 1'b0;
    for (int k = 0; k < NSLOTS; k++) begin
      tb_filter[k] = '0;
      tb_active[k] = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      mp_valid[b] = 1'b0;
      mp_set[b] = 0;
      stream_on[b] = 1'b0;
      sv_offer_last[b] = -1;
      starve_clear(b);
    end
    $display(
        "l2tlb bench: NCORES %0d L2_ENTRIES %0d L2_WAYS %0d NWALKERS %0d NDOMAINS %0d SP_ENTRIES %0d seed %0d",
        NCORES, L2_ENTRIES, L2_WAYS, NWALKERS, NDOMAINS, SP_ENTRIES, seed);

    phase_reset_edge();
    phase_latency();
    phase_coalesce();
    phase_table_full();
    phase_race();
    phase_unkeyed();
    phase_global_rewrite();
    phase_walker_fairness();
    phase_plru_isolation(1'b0);
    phase_plru_isolation(1'b1);
    phase_fences();
    phase_sp_write_race();
    phase_slot_sweep();
    phase_napot();
    phase_private();
    phase_update_retry();
    phase_a_clear();
    phase_in_place();
    phase_sp_newest();
    phase_detach();
    phase_starve();

    // masks: disjoint, overlapping and zero, with few sets so that fills evict
    mix_domains.delete();
    for (int d = 0; d < 3 && d < NDOMAINS; d++) mix_domains.push_back(d);
    regions.delete();
    set_span = 2;
    set_mask(0, 16'h5555);
    set_mask(1, 16'haaaa);
    if (NDOMAINS > 2) set_mask(2, 16'h0000);
    flush_domain(16'h7);
    random_phase("disjoint and zero masks", 3000, 24, 0, 0);
    set_mask(0, 16'hffff);
    set_mask(1, 16'h00f0);
    if (NDOMAINS > 2) set_mask(2, 16'h0ff0);
    flush_domain(16'h7);
    random_phase("overlapping masks", 3000, 24, 0, 0);
    for (int d = 0; d < 3 && d < NDOMAINS; d++) set_mask(d, 16'hffff);
    flush_domain(16'h7);

    // everything at once: faults, superpages, duplicates, stale and unkeyed domains, flushes
    mix_domains.delete();
    for (int d = 0; d < NDOMAINS && d < 5; d++) mix_domains.push_back(d);
    key_valid[mix_domains[mix_domains.size()-1]] = 1'b0;
    regions.push_back('{dom: 0, kind: KIND_S, vmid: 0, base: 47'h12_3400_0000 & ~47'h1ff,
                      size: SIZE_2M});
    regions.push_back('{dom: 1 % NDOMAINS, kind: KIND_VS, vmid: 3,
                      base: 47'h00_5500_0000 & ~47'h3ffff, size: SIZE_1G});
    regions.push_back('{dom: 0, kind: KIND_G, vmid: 5, base: 47'h01_0000_0200 & ~47'h1ff,
                      size: SIZE_2M});
    // 64 KiB pages of every kind, in the set array
    regions.push_back('{dom: 1 % NDOMAINS, kind: KIND_S, vmid: 0, base: 47'h00_0000_1230,
                      size: SIZE_64K});
    regions.push_back('{dom: 0, kind: KIND_VS, vmid: 5, base: 47'h00_0777_0040,
                      size: SIZE_64K});
    regions.push_back('{dom: 2 % NDOMAINS, kind: KIND_VS, vmid: 3, base: 47'h00_0777_0050,
                      size: SIZE_64K});
    regions.push_back('{dom: 1 % NDOMAINS, kind: KIND_G, vmid: 3, base: 47'h00_0042_1110,
                      size: SIZE_64K});
    // the two sizes of a level-3 and a level-4 leaf, with page numbers above bit 37
    regions.push_back('{dom: 0, kind: KIND_S, vmid: 0, base: 47'h5ab8_1234_5678 & ~low_mask(
                      SIZE_256T), size: SIZE_256T});
    regions.push_back('{dom: 1 % NDOMAINS, kind: KIND_G, vmid: 5, base: 47'h310e_0000_1234 &
                      ~low_mask(SIZE_512G), size: SIZE_512G});
    regions.push_back('{dom: 2 % NDOMAINS, kind: KIND_VS, vmid: 3, base: 47'h4420_0000_0042 &
                      ~low_mask(SIZE_256T), size: SIZE_256T});
    fault_pct = 8;
    private_pct = 10;
    uretry_pct = 20;
    aclear_pct = 5;
    set_span  = 4;
    random_phase("mixed, small page set", 8000, 40, 1, 0);
    set_span = SETS;
    random_phase("mixed, large page set", 8000, 2000, 1, 0);
    req_pct  = 70;
    take_pct = 50;
    walk_max = 60;
    random_phase("mixed, heavy load with reset", 8000, 200, 1, 1);
    req_pct  = 30;
    take_pct = 80;
    walk_max = 20;
    fence_pct = 3;
    mop_pct = 10;
    block_pct = 5;
    resend_pct = 2;
    wres_detach_pct = 2;
    random_phase("mixed, fences with probes, scans and clears", 8000, 60, 1, 0);
    resend_pct = 0;
    wres_detach_pct = 0;
    fence_pct = 0;
    mop_pct = 0;
    block_pct = 0;
    lookup_block = 1'b0;
    for (int k = 0; k < NSLOTS; k++) tb_active[k] = 1'b0;
    private_pct = 0;
    uretry_pct = 0;
    aclear_pct = 0;

    phase_plru_mask_write();

    $display(
        "lookups %0d hits %0d (superpage %0d) joins %0d (forced %0d) allocations %0d retries %0d",
        n_lookup, n_hit, n_sp_hit, n_join, n_forced_join, n_alloc, n_retry);
    $display("walks %0d fills %0d set writes %0d superpage writes %0d duplicates %0d no way %0d",
             n_walk, n_fill, n_set_write, n_sp_write, n_dup, n_no_way);
    $display(
        "faults %0d stale %0d unkeyed %0d flushed %0d wake-ups %0d lapses %0d flushes %0d rekeys %0d resets %0d",
        n_fault, n_stale, n_unkeyed, n_killed, n_wake, n_lapse, n_flush, n_rekey, n_reset);
    $display("reservations %0d taken by their holders %0d, made on an entry left free %0d", n_resv,
             n_resv_taken, n_spare);
    $display("reservations given in the cycle of the holder's own retry %0d", n_resv_retried);
    $display("lookup-starvation holds %0d, counts cleared without an entry while held %0d",
             n_starve_hold, n_starve_open);
    $display(
        "maintenance ops %0d clearing %0d ways, one-cycle clears %0d, superpage clears %0d, fills fenced %0d, set hits lost in s3 %0d, superpage writes killed %0d",
        n_mop, n_mop_clear, n_fence_clear, n_sp_fence_clear, n_fill_fenced, n_hit_lost, n_sp_killed);
    $display("64 KiB fills %0d marked hits %0d, marked entries cleared by SFENCE.VMA %0d, HFENCE.VVMA %0d, HFENCE.GVMA %0d, by probes %0d",
             n_napot_fill, n_napot_hit, n_napot_clear[KIND_S], n_napot_clear[KIND_VS],
             n_napot_clear[KIND_G], n_napot_mop_clear);
    if (n_mop_clear == 0 || n_fence_clear == 0 || n_sp_fence_clear == 0 || n_fill_fenced == 0 ||
        n_hit_lost == 0)
      fail("a fence feature was never exercised");
    if (n_napot_fill == 0 || n_napot_hit == 0 || n_napot_clear[KIND_S] == 0 ||
        n_napot_clear[KIND_VS] == 0 || n_napot_clear[KIND_G] == 0 || n_napot_mop_clear == 0)
      fail("a 64 KiB feature was never exercised");
    $display(
        "private misses %0d walking alone %0d, update retries %0d, A clear %0d, in place %0d (marked %0d), superpage replacements of larger %0d equal %0d smaller %0d",
        n_private, n_private_alloc, n_uretry, n_unused, n_in_place, n_in_place_napot,
        n_sp_replace[0], n_sp_replace[1], n_sp_replace[2]);
    if (n_private_alloc == 0 || n_uretry == 0 || n_unused == 0 || n_in_place == 0 ||
        n_in_place_napot == 0 || n_sp_replace[0] == 0 || n_sp_replace[1] == 0 ||
        n_sp_replace[2] == 0)
      fail("a release 1.2 feature was never exercised");
    $display(
        "detached entries %0d (queued %0d, allocated %0d), lookups at the input %0d in s1 %0d s2 %0d s3 %0d, re-sends %0d, walk results %0d, fills held back %0d, answers %0d",
        n_detach_entry, n_detach_queued, n_detach_alloc, n_detach_input, n_detach_s1, n_detach_pipe,
        n_detach_s3, n_detach_resend, n_detach_wres, n_detach_fill, n_detach_rsp);
    if (n_detach_entry == 0 || n_detach_queued == 0 || n_detach_alloc == 0 || n_detach_input == 0 ||
        n_detach_s1 == 0 ||
        n_detach_pipe == 0 || n_detach_s3 == 0 || n_detach_resend == 0 || n_detach_wres == 0 ||
        n_detach_fill == 0 || n_detach_rsp == 0)
      fail("a release 1.3 feature was never exercised");
    if (n_hit == 0 || n_join == 0 || n_set_write == 0 || n_sp_write == 0 || n_dup == 0 ||
        n_fault == 0 || n_stale + n_unkeyed == 0 || n_sp_hit == 0)
      fail("a feature was never exercised");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
