`include "gcr_defs.vh"

module tb_l1tlb #(
  parameter int L1_ENTRIES = 32,
  parameter int NDOMAINS   = 16,
  parameter int NCORES     = 8
);

  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  localparam int CORE = 5;
  localparam int TLB = 1;
  localparam int XRSP_W = `GCR_XRSP_W;
  localparam int XRES_W = `GCR_XRES_W;
  localparam int L2REQ_W = `GCR_L2REQ_W;
  localparam int L2RSP_W = `GCR_L2RSP_W;
  localparam int TAG_AGE_LIMIT = 4000;
  localparam int CYCLE_LIMIT = 3000000;

  localparam int ST_IDLE = 0;
  localparam int ST_SEND = 1;
  localparam int ST_FLIGHT = 2;
  localparam int ST_WAIT = 3;
  localparam int ST_HOLD = 4;

  localparam int CL_ERROR = 0;
  localparam int CL_BARE = 1;
  localparam int CL_ADDRESS = 2;
  localparam int CL_LOOKUP = 3;

  localparam int OUT_NONE = 0;
  localparam int OUT_IMMEDIATE = 1;
  localparam int OUT_HIT = 2;
  localparam int OUT_MISS = 3;
  localparam int OUT_FORCED = 4;

  // clock, reset and dut
  logic clk = 1'b0;
  logic rst;

  always #5 clk = ~clk;

  logic                               s_req_valid;
  logic                               s_req_ready;
  logic [`GCR_XREQ_W-1:0]             s_req;
  logic [`GCR_BANK_W-1:0]             s_req_bank;
  logic [`GCR_SET_W_MAX-1:0]          s_req_set;
  logic [`GCR_KEYGEN_W-1:0]           s_req_keygen;
  logic                               m_rsp_valid;
  logic                               m_rsp_ready;
  logic                               m_rsp_offered;
  logic [XRSP_W-1:0]                  m_rsp;
  logic [`GCR_MSHRS-1:0]              m_l2req_valid;
  logic [`GCR_MSHRS-1:0]              m_l2req_ready;
  logic [`GCR_MSHRS*L2REQ_W-1:0]      m_l2req;
  logic                               s_l2rsp_valid;
  logic                               s_l2rsp_mshr;
  logic [L2RSP_W-1:0]                 s_l2rsp;
  logic [`GCR_NBANKS-1:0]             s_wake_valid;
  logic [`GCR_NBANKS*`GCR_DOM_W-1:0]  s_wake_domain;
  logic                               flush_fence_valid;
  logic [`GCR_FENCE_W-1:0]            flush_fence;
  logic [SLOTS-1:0]                   flush_slot;
  logic                               flush_domain_valid;
  logic [NDOMAINS-1:0]                flush_domains;
  logic [NDOMAINS*`GCR_QUOTA_W-1:0]   quota;
  logic [NDOMAINS-1:0]                ct_enable;
  logic [NDOMAINS*`GCR_CT_DL_W-1:0]   ct_deadline;
  logic                               m_rsp_blocked;
  logic                               m_rsp_release;
  logic [`GCR_MSHRS-1:0]              ct_peer_pending;
  logic [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_peer_remain;
  logic [`GCR_MSHRS-1:0]              ct_pending;
  logic [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_remain;
  logic [SLOTS-1:0]                   fence_drain;
  logic                               fence_hold;
  logic                               fault_valid;
  logic [`GCR_FREC_W-1:0]             fault_rec;
  logic                               overrun_valid;
  logic [`GCR_DOM_W-1:0]              overrun_domain;

  gcr_l1tlb #(
    .CORE      (CORE),
    .TLB       (TLB),
    .L1_ENTRIES(L1_ENTRIES),
    .NDOMAINS  (NDOMAINS),
    .NCORES    (NCORES)
  ) dut (
    .clk               (clk),
    .rst               (rst),
    .s_req_valid       (s_req_valid),
    .s_req_ready       (s_req_ready),
    .s_req             (s_req),
    .s_req_bank        (s_req_bank),
    .s_req_set         (s_req_set),
    .s_req_keygen      (s_req_keygen),
    .m_rsp_valid       (m_rsp_valid),
    .m_rsp_ready       (m_rsp_ready),
    .m_rsp_offered     (m_rsp_offered),
    .m_rsp             (m_rsp),
    .m_l2req_valid     (m_l2req_valid),
    .m_l2req_ready     (m_l2req_ready),
    .m_l2req           (m_l2req),
    .s_l2rsp_valid     (s_l2rsp_valid),
    .s_l2rsp_mshr      (s_l2rsp_mshr),
    .s_l2rsp           (s_l2rsp),
    .s_wake_valid      (s_wake_valid),
    .s_wake_domain     (s_wake_domain),
    .flush_fence_valid (flush_fence_valid),
    .flush_fence       (flush_fence),
    .flush_slot        (flush_slot),
    .flush_domain_valid(flush_domain_valid),
    .flush_domains     (flush_domains),
    .quota             (quota),
    .ct_enable         (ct_enable),
    .ct_deadline       (ct_deadline),
    .m_rsp_blocked     (m_rsp_blocked),
    .m_rsp_release     (m_rsp_release),
    .ct_peer_pending   (ct_peer_pending),
    .ct_peer_remain    (ct_peer_remain),
    .ct_pending        (ct_pending),
    .ct_remain         (ct_remain),
    .fence_drain       (fence_drain),
    .fence_hold        (fence_hold),
    .fault_valid       (fault_valid),
    .fault_rec         (fault_rec),
    .overrun_valid     (overrun_valid),
    .overrun_domain    (overrun_domain)
  );

  // random numbers, own generator so every simulator draws the same stream
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int rnd(int n);
    if (n <= 1) return 0;
    return int'(rnd64() % longint'(n));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic longint unsigned mix(longint unsigned x);
    x = x + 64'h9e3779b97f4a7c15;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  // error reporting
  int errors = 0;
  int cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // request record
  typedef struct packed {
    logic [31:0] id;
    logic [7:0]  tag;
    logic [63:0] va;
    logic [1:0]  acc;
    logic [1:0]  priv;
    logic        virt;
    logic        sum;
    logic        mxr;
    logic        gmxr;
    logic [15:0] asid;
    logic [13:0] vmid;
    logic [3:0]  dom;
    logic [3:0]  s1mode;
    logic [43:0] s1ppn;
    logic [3:0]  gmode;
    logic [43:0] gppn;
    logic        adue;
    logic        gadue;
    logic [1:0]  bank;
    logic [8:0]  set;
    logic [1:0]  keygen;
  } req_t;

  // translation result fields
  typedef struct packed {
    logic        uretry;
    logic        abit;
    logic        implw;
    logic        s1valid;
    logic        impl;
    logic [46:0] gpage;
    logic [5:0]  gperm;
    logic [6:0]  s1perm;
    logic [2:0]  s1size;
    logic [2:0]  size;
    logic [43:0] ppn;
    logic [1:0]  status;
  } xres_t;

  // reference cache entry
  typedef struct {
    int          uid;
    logic [1:0]  kind;
    logic [3:0]  dom;
    logic [13:0] vmid;
    logic [15:0] asid;
    logic        g;
    logic [46:0] vpn;
    logic [2:0]  size;
    logic [2:0]  s1size;
    xres_t       xres;
    bit          gmxr;
    bit          maybe;
    int          maybe_cycle;
  } entry_t;

  function automatic logic [`GCR_XREQ_W-1:0] pack_req(req_t r);
    logic [`GCR_XREQ_W-1:0] v;
    v = '0;
    v[`GCR_XREQ_TAG] = r.tag;
    v[`GCR_XREQ_VA] = r.va;
    v[`GCR_XREQ_ACC] = r.acc;
    v[`GCR_XREQ_PRIV] = r.priv;
    v[`GCR_XREQ_VIRT] = r.virt;
    v[`GCR_XREQ_SUM] = r.sum;
    v[`GCR_XREQ_MXR] = r.mxr;
    v[`GCR_XREQ_GMXR] = r.gmxr;
    v[`GCR_XREQ_ASID] = r.asid;
    v[`GCR_XREQ_VMID] = r.vmid;
    v[`GCR_XREQ_DOM] = r.dom;
    v[`GCR_XREQ_S1MODE] = r.s1mode;
    v[`GCR_XREQ_S1PPN] = r.s1ppn;
    v[`GCR_XREQ_GMODE] = r.gmode;
    v[`GCR_XREQ_GPPN] = r.gppn;
    v[`GCR_XREQ_ADUE] = r.adue;
    v[`GCR_XREQ_GADUE] = r.gadue;
    return v;
  endfunction

  function automatic logic [XRES_W-1:0] pack_xres(xres_t x);
    logic [XRES_W-1:0] v;
    v = '0;
    v[`GCR_XRES_STATUS] = x.status;
    v[`GCR_XRES_PPN] = x.ppn;
    v[`GCR_XRES_SIZE] = x.size;
    v[`GCR_XRES_S1SIZE] = x.s1size;
    v[`GCR_XRES_S1PERM] = x.s1perm;
    v[`GCR_XRES_GPERM] = x.gperm;
    v[`GCR_XRES_GPAGE] = x.gpage;
    v[`GCR_XRES_IMPL] = x.impl;
    v[`GCR_XRES_S1VALID] = x.s1valid;
    v[`GCR_XRES_IMPLW] = x.implw;
    v[`GCR_XRES_ABIT] = x.abit;
    v[`GCR_XRES_URETRY] = x.uretry;
    return v;
  endfunction

  function automatic logic [XRSP_W-1:0] make_rsp(logic [7:0] tag, logic [55:0] pa, bit fault,
                                                 logic [4:0] cause, logic [63:0] gpa, bit impl);
    logic [XRSP_W-1:0] v;
    v = '0;
    v[`GCR_XRSP_TAG] = tag;
    v[`GCR_XRSP_PA] = pa;
    v[`GCR_XRSP_FAULT] = fault;
    v[`GCR_XRSP_CAUSE] = cause;
    v[`GCR_XRSP_GPA] = gpa;
    v[`GCR_XRSP_IMPL] = impl;
    return v;
  endfunction

  // reference: request classification
  function automatic logic [1:0] kind_of(req_t r);
    if (!r.virt) return `GCR_KIND_S;
    if (r.s1mode != `GCR_MODE_BARE) return `GCR_KIND_VS;
    return `GCR_KIND_G;
  endfunction

  function automatic bit mode_defined(logic [3:0] mode);
    return mode == 4'd0 || mode == 4'd8 || mode == 4'd9 || mode == 4'd10;
  endfunction

  function automatic bit sign_extended(logic [63:0] va, int top);
    logic [63:0] high;
    high = va >> top;
    return high == '0 || high == ({64{1'b1}} >> top);
  endfunction

  function automatic int class_of(req_t r);
    bit machine;
    machine = r.priv == `GCR_PRIV_M;
    if (int'(r.dom) >= NDOMAINS) return CL_ERROR;
    if (r.priv == 2'd2) return CL_ERROR;
    if (!machine && !mode_defined(r.s1mode)) return CL_ERROR;
    if (!machine && r.virt && !mode_defined(r.gmode)) return CL_ERROR;
    if (machine) return CL_BARE;
    if (r.s1mode == 0 && (!r.virt || r.gmode == 0)) return CL_BARE;
    if (kind_of(r) == `GCR_KIND_G) begin
      if (r.gmode == `GCR_MODE_SV39 && (r.va >> 41) != 0) return CL_ADDRESS;
      if (r.gmode == `GCR_MODE_SV48 && (r.va >> 50) != 0) return CL_ADDRESS;
      if (r.gmode == `GCR_MODE_SV57 && (r.va >> 59) != 0) return CL_ADDRESS;
    end else begin
      if (r.s1mode == `GCR_MODE_SV39 && !sign_extended(r.va, 38)) return CL_ADDRESS;
      if (r.s1mode == `GCR_MODE_SV48 && !sign_extended(r.va, 47)) return CL_ADDRESS;
      if (r.s1mode == `GCR_MODE_SV57 && !sign_extended(r.va, 56)) return CL_ADDRESS;
    end
    return CL_LOOKUP;
  endfunction

  // exception code: 0 access fault, 1 page fault, 2 guest-page fault
  function automatic logic [4:0] cause_of(logic [1:0] acc, int fault_kind);
    logic [4:0] fetch_codes[3];
    logic [4:0] load_codes[3];
    logic [4:0] store_codes[3];
    fetch_codes = '{5'd1, 5'd12, 5'd20};
    load_codes = '{5'd5, 5'd13, 5'd21};
    store_codes = '{5'd7, 5'd15, 5'd23};
    if (acc == `GCR_ACC_FETCH) return fetch_codes[fault_kind];
    if (acc == `GCR_ACC_STORE) return store_codes[fault_kind];
    return load_codes[fault_kind];
  endfunction

  // reference: privileged-spec permission rules
  function automatic bit first_stage_allows(req_t r, logic [6:0] p);
    bit readable;
    if (!p[`GCR_S1_A]) return 0;
    if (r.priv == `GCR_PRIV_U) begin
      if (!p[`GCR_S1_U]) return 0;
    end else if (p[`GCR_S1_U]) begin
      if (r.acc == `GCR_ACC_FETCH) return 0;
      if (!r.sum) return 0;
    end
    readable = p[`GCR_S1_R] || (r.mxr && p[`GCR_S1_X]);
    case (r.acc)
      `GCR_ACC_FETCH: return p[`GCR_S1_X];
      `GCR_ACC_LOAD: return readable;
      `GCR_ACC_HLVX: return p[`GCR_S1_X];
      default: return p[`GCR_S1_W] && p[`GCR_S1_D];
    endcase
  endfunction

  function automatic bit gstage_allows(req_t r, logic [5:0] p);
    if (!p[`GCR_GS_U] || !p[`GCR_GS_A]) return 0;
    case (r.acc)
      `GCR_ACC_FETCH: return p[`GCR_GS_X];
      `GCR_ACC_LOAD: return p[`GCR_GS_R] || (r.gmxr && p[`GCR_GS_X]);
      `GCR_ACC_HLVX: return p[`GCR_GS_X];
      default: return p[`GCR_GS_W] && p[`GCR_GS_D];
    endcase
  endfunction

  function automatic bit first_checked(req_t r);
    return kind_of(r) != `GCR_KIND_G;
  endfunction

  function automatic bit gstage_checked(req_t r);
    return kind_of(r) != `GCR_KIND_S && r.gmode != `GCR_MODE_BARE;
  endfunction

  // page number bits below a page size: 4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB, 256 TiB
  function automatic int size_shift(logic [2:0] size);
    case (size)
      `GCR_SIZE_4K: return 0;
      `GCR_SIZE_64K: return 4;
      `GCR_SIZE_2M: return 9;
      `GCR_SIZE_1G: return 18;
      `GCR_SIZE_512G: return 27;
      default: return 36;
    endcase
  endfunction

  function automatic logic [55:0] translate_pa(logic [43:0] ppn, logic [2:0] size, logic [63:0] va);
    logic [67:0] base;
    logic [67:0] keep;
    base = {12'b0, ppn, 12'b0};
    keep = (68'd1 << (12 + size_shift(size))) - 68'd1;
    return 56'((base & ~keep) | ({4'b0, va} & keep));
  endfunction

  // expected response for an immediate class
  function automatic logic [XRSP_W-1:0] immediate_result(req_t r, int klass);
    case (klass)
      CL_ERROR: return make_rsp(r.tag, '0, 1, cause_of(r.acc, 0), '0, 0);
      CL_BARE: return make_rsp(r.tag, r.va[55:0], 0, '0, '0, 0);
      default: begin
        if (kind_of(r) == `GCR_KIND_G) return make_rsp(r.tag, '0, 1, cause_of(r.acc, 2), r.va, 0);
        return make_rsp(r.tag, '0, 1, cause_of(r.acc, 1), '0, 0);
      end
    endcase
  endfunction

  // expected response for a translation; needs_gpa is set for a g-stage permission failure
  function automatic logic [XRSP_W-1:0] translated_result(req_t r, xres_t x, output bit needs_gpa);
    bit first_ok;
    bit gstage_ok;
    logic [63:0] gpa;
    logic [XRSP_W-1:0] value;
    needs_gpa = 0;
    first_ok = !first_checked(r) || first_stage_allows(r, x.s1perm);
    gstage_ok = !gstage_checked(r) || gstage_allows(r, x.gperm);
    gpa = 64'({x.gpage, r.va[11:0]});
    case (x.status)
      `GCR_ST_OK: begin
        if (!first_ok) return make_rsp(r.tag, '0, 1, cause_of(r.acc, 1), '0, 0);
        if (!gstage_ok) begin
          needs_gpa = 1;
          return make_rsp(r.tag, '0, 1, cause_of(r.acc, 2), gpa, 0);
        end
        return make_rsp(r.tag, translate_pa(x.ppn, x.size, r.va), 0, '0, '0, 0);
      end
      `GCR_ST_PF: return make_rsp(r.tag, '0, 1, cause_of(r.acc, 1), '0, 0);
      `GCR_ST_GPF: begin
        // an implicit fault's offset comes in the low ppn bits, a final one's from the request
        if (x.s1valid && !first_ok) return make_rsp(r.tag, '0, 1, cause_of(r.acc, 1), '0, 0);
        value = make_rsp(r.tag, '0, 1, cause_of(r.acc, 2),
                         64'({x.gpage, x.impl ? x.ppn[11:0] : r.va[11:0]}), x.impl);
        // the implicit write of an update is told apart only on an implicit fault
        value[`GCR_XRSP_IMPLW] = x.impl && x.implw;
        return value;
      end
      default: begin
        // a bus error in the final g-stage walk comes after the first-stage check
        if (x.s1valid && !first_ok) return make_rsp(r.tag, '0, 1, cause_of(r.acc, 1), '0, 0);
        return make_rsp(r.tag, '0, 1, cause_of(r.acc, 0), '0, 0);
      end
    endcase
  endfunction

  // Re-send reasons of the release 1.2 decision table. A stage needs an update when its
  // check passes with a and d taken as set, and a is clear, or d for a store.
  localparam int RS_NONE = 0;
  localparam int RS_FIRST_AD = 1;
  localparam int RS_GSTAGE_AD = 2;
  localparam int RS_GSTAGE_GPA = 3;
  localparam int RS_ABIT = 4;
  localparam int RS_URETRY = 5;

  function automatic bit first_needs_ad(req_t r, logic [6:0] p);
    logic [6:0] updated;
    updated = p;
    updated[`GCR_S1_A] = 1'b1;
    updated[`GCR_S1_D] = 1'b1;
    if (!first_checked(r) || !first_stage_allows(r, updated)) return 0;
    return !p[`GCR_S1_A] || (r.acc == `GCR_ACC_STORE && !p[`GCR_S1_D]);
  endfunction

  function automatic bit gstage_needs_ad(req_t r, logic [5:0] p);
    logic [5:0] updated;
    updated = p;
    updated[`GCR_GS_A] = 1'b1;
    updated[`GCR_GS_D] = 1'b1;
    if (!gstage_checked(r) || !gstage_allows(r, updated)) return 0;
    return !p[`GCR_GS_A] || (r.acc == `GCR_ACC_STORE && !p[`GCR_GS_D]);
  endfunction

  // a walk of a private request is final: what it could not set becomes a fault
  function automatic int resend_reason(req_t r, xres_t x, bit walk, bit private_req);
    bit final_walk;
    final_walk = walk && private_req;
    if (x.uretry) return RS_URETRY;
    if (x.status == `GCR_ST_OK) begin
      if (first_checked(r) && !first_stage_allows(r, x.s1perm)) begin
        return (r.adue && !final_walk && first_needs_ad(r, x.s1perm)) ? RS_FIRST_AD : RS_NONE;
      end
      if (gstage_checked(r) && !gstage_allows(r, x.gperm)) begin
        if (!walk) return RS_GSTAGE_GPA;
        return (r.gadue && !final_walk && gstage_needs_ad(r, x.gperm)) ? RS_GSTAGE_AD : RS_NONE;
      end
      return RS_NONE;
    end
    // a final g-stage fault comes after the first stage, whose d a store still sets
    if (x.status != `GCR_ST_PF && x.s1valid && !x.impl && first_checked(r) &&
        !first_stage_allows(r, x.s1perm)) begin
      return (r.adue && !final_walk && first_needs_ad(r, x.s1perm)) ? RS_FIRST_AD : RS_NONE;
    end
    if (x.status == `GCR_ST_GPF && x.abit && r.gadue && !final_walk) return RS_ABIT;
    // a valid first-stage leaf that fails only on a or d is still updated under its enable
    if (x.status != `GCR_ST_PF && x.s1valid && first_checked(r) && !first_stage_allows(r, x.s1perm)
        && r.adue && !final_walk && first_needs_ad(r, x.s1perm)) begin
      return RS_FIRST_AD;
    end
    return RS_NONE;
  endfunction

  // private: a forced walk, or the miss of a constant-time domain's request with an enable set
  function automatic bit private_of(req_t r, bit forced, bit paced);
    return forced || (paced && (r.adue || r.gadue));
  endfunction

  // expected l2 request word for an mshr
  function automatic logic [L2REQ_W-1:0] expected_l2req(req_t r, bit forced, bit paced, bit detach, int mshr);
    logic [`GCR_PACC_W-1:0] pacc;
    logic [L2REQ_W-1:0] v;
    logic [1:0] kind;
    bit gstage_used;
    kind = kind_of(r);
    gstage_used = kind != `GCR_KIND_S && r.gmode != 0;
    v = '0;
    v[`GCR_CTX_VPN] = r.va[58:12];
    v[`GCR_CTX_KIND] = kind;
    v[`GCR_CTX_ASID] = (kind == `GCR_KIND_G) ? 16'd0 : r.asid;
    v[`GCR_CTX_VMID] = (kind == `GCR_KIND_S) ? 14'd0 : r.vmid;
    v[`GCR_CTX_DOM] = r.dom;
    v[`GCR_CTX_GMXR] = gstage_used ? r.gmxr : 1'b0;
    v[`GCR_CTX_S1MODE] = (kind == `GCR_KIND_G) ? 4'd0 : r.s1mode;
    v[`GCR_CTX_S1PPN] = (kind == `GCR_KIND_G) ? 44'd0 : r.s1ppn;
    v[`GCR_CTX_GMODE] = gstage_used ? r.gmode : 4'd0;
    v[`GCR_CTX_GPPN] = gstage_used ? r.gppn : 44'd0;
    v[`GCR_L2REQ_SET] = r.set;
    v[`GCR_L2REQ_BANK] = r.bank;
    v[`GCR_L2REQ_KEYGEN] = r.keygen;
    v[`GCR_L2REQ_FORCED] = forced || detach;
    v[`GCR_L2REQ_CT] = paced;
    v[`GCR_L2REQ_SRC] = {4'(CORE), 1'(TLB), 1'(mshr)};
    pacc = '0;
    pacc[`GCR_PACC_ACC] = r.acc;
    pacc[`GCR_PACC_PRIV] = r.priv;
    pacc[`GCR_PACC_SUM] = r.sum;
    pacc[`GCR_PACC_MXR] = r.mxr;
    pacc[`GCR_PACC_ADUE] = r.adue;
    pacc[`GCR_PACC_GADUE] = r.gadue;
    pacc[`GCR_PACC_PRIVATE] = private_of(r, forced || detach, paced);
    pacc[`GCR_PACC_DETACH] = detach;
    v[`GCR_L2REQ_PACC] = pacc;
    return v;
  endfunction

  // reference: entry matching, duplicates and the fence filter
  function automatic bit covers(logic [46:0] vpn, logic [2:0] size, logic [46:0] other);
    return (vpn >> size_shift(size)) == (other >> size_shift(size));
  endfunction

  function automatic bit entry_matches(entry_t e, req_t r);
    logic [1:0] kind;
    kind = kind_of(r);
    if (e.kind != kind || e.dom != r.dom) return 0;
    if (kind != `GCR_KIND_S && e.vmid != r.vmid) return 0;
    if (kind != `GCR_KIND_G && !e.g && e.asid != r.asid) return 0;
    if (e.gmxr && !r.gmxr) return 0;
    return covers(e.vpn, e.size, r.va[58:12]);
  endfunction

  function automatic bit entries_collide(entry_t a, entry_t b);
    logic [2:0] larger;
    if (a.kind != b.kind || a.dom != b.dom) return 0;
    if (a.kind != `GCR_KIND_S && a.vmid != b.vmid) return 0;
    if (a.kind != `GCR_KIND_G && !a.g && !b.g && a.asid != b.asid) return 0;
    larger = (a.size > b.size) ? a.size : b.size;
    return covers(a.vpn, larger, b.vpn);
  endfunction

  function automatic bit fence_removes(entry_t e, logic [`GCR_FENCE_W-1:0] f);
    bit by_address;
    bit by_asid;
    by_address = f[`GCR_FENCE_AV];
    by_asid = f[`GCR_FENCE_ASV];
    if (f[`GCR_FENCE_DONLY] && e.dom != f[`GCR_FENCE_DOM]) return 0;
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: begin
        if (e.kind != `GCR_KIND_S) return 0;
        if (by_address && !covers(e.vpn, e.size, f[`GCR_FENCE_VPN])) return 0;
        if (by_asid && (e.g || e.asid != f[`GCR_FENCE_ASID])) return 0;
        return 1;
      end
      `GCR_FENCE_VVMA: begin
        if (e.kind != `GCR_KIND_VS || e.vmid != f[`GCR_FENCE_VMID]) return 0;
        if (by_address && !covers(e.vpn, e.s1size, f[`GCR_FENCE_VPN])) return 0;
        if (by_asid && (e.g || e.asid != f[`GCR_FENCE_ASID])) return 0;
        return 1;
      end
      default: begin
        // the reserved type 3 is treated as hfence.gvma
        if (e.kind == `GCR_KIND_S) return 0;
        if (f[`GCR_FENCE_VMV] && e.vmid != f[`GCR_FENCE_VMID]) return 0;
        if (by_address && e.kind == `GCR_KIND_G && !covers(e.vpn, e.size, f[`GCR_FENCE_VPN])) return 0;
        return 1;
      end
    endcase
  endfunction

  // a fence reaches a request in flight when it matches the request's context at any address
  function automatic bit fence_reaches(req_t r, logic [`GCR_FENCE_W-1:0] f);
    logic [1:0] kind;
    bit asid_ok;
    kind = kind_of(r);
    if (f[`GCR_FENCE_DONLY] && r.dom != f[`GCR_FENCE_DOM]) return 0;
    asid_ok = !f[`GCR_FENCE_ASV] || r.asid == f[`GCR_FENCE_ASID];
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: return kind == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA: return kind == `GCR_KIND_VS && r.vmid == f[`GCR_FENCE_VMID] && asid_ok;
      default: return kind != `GCR_KIND_S && (!f[`GCR_FENCE_VMV] || r.vmid == f[`GCR_FENCE_VMID]);
    endcase
  endfunction

  // The translation a held response is judged by at a fence, as the entry it would fill. A
  // fault counts as a non-global 4 KiB page of its request.
  function automatic entry_t held_entry(req_t r, xres_t x, bit fault);
    entry_t e;
    e = '{default: 0};
    e.kind = kind_of(r);
    e.dom = r.dom;
    e.vmid = r.vmid;
    e.asid = r.asid;
    e.vpn = r.va[58:12];
    e.size = fault ? `GCR_SIZE_4K : x.size;
    e.s1size = fault ? `GCR_SIZE_4K : x.s1size;
    e.g = !fault && x.s1perm[`GCR_S1_G];
    return e;
  endfunction

  function automatic void judge_held(int t, logic [`GCR_FENCE_W-1:0] f, logic [SLOTS-1:0] slot);
    int hits;
    hits = 0;
    foreach (tag_translation[t][i]) if (fence_removes(tag_translation[t][i], f)) hits++;
    if (hits == 0) return;
    if (hits == tag_translation[t].size()) drain_mark[t] |= slot;
    else drain_unsure[t] |= slot;
  endfunction

  // page-table world seen by the l2 model
  int unsigned world_epoch = 0;
  bit knob_fault_all = 0;
  xres_t world_override[string];

  function automatic string page_key(req_t r);
    logic [1:0] kind;
    kind = kind_of(r);
    return $sformatf("%0d/%0d/%0d/%0d/%0h", kind, r.dom, (kind == `GCR_KIND_S) ? 0 : r.vmid,
                     (kind == `GCR_KIND_G) ? 0 : r.asid, r.va[58:12]);
  endfunction

  function automatic logic [2:0] region_size(longint unsigned key, logic [46:0] vpn);
    if (mix(key ^ 64'h66 ^ longint'(vpn >> 36)) % 40 == 0) return `GCR_SIZE_256T;
    if (mix(key ^ 64'h11 ^ longint'(vpn >> 27)) % 16 == 0) return `GCR_SIZE_512G;
    if (mix(key ^ 64'h22 ^ longint'(vpn >> 18)) % 6 == 0) return `GCR_SIZE_1G;
    if (mix(key ^ 64'h33 ^ longint'(vpn >> 9)) % 3 == 0) return `GCR_SIZE_2M;
    if (mix(key ^ 64'h55 ^ longint'(vpn >> 4)) % 3 == 0) return `GCR_SIZE_64K;
    return `GCR_SIZE_4K;
  endfunction

  function automatic xres_t world_lookup(req_t r);
    xres_t x;
    logic [1:0] kind;
    logic [46:0] vpn;
    longint unsigned key;
    longint unsigned h1;
    longint unsigned h2;
    longint unsigned h3;
    logic [2:0] first_size;
    logic [2:0] gstage_size;
    bit global_page;
    int pick;
    kind = kind_of(r);
    vpn = r.va[58:12];
    if (world_override.exists(page_key(r))) return world_override[page_key(r)];
    key = mix({32'(world_epoch), 20'(kind), 4'(r.dom)} ^ (longint'(kind == `GCR_KIND_S ? 14'd0 : r.vmid) << 40));
    first_size = (kind == `GCR_KIND_G) ? `GCR_SIZE_4K : region_size(key ^ 64'h100, vpn);
    gstage_size = (kind == `GCR_KIND_S) ? `GCR_SIZE_256T : region_size(key ^ 64'h200, vpn);
    x = '0;
    x.size = (first_size < gstage_size) ? first_size : gstage_size;
    if (kind == `GCR_KIND_G) x.size = gstage_size;
    x.s1size = (kind == `GCR_KIND_G) ? x.size : first_size;
    // a napot first-stage leaf over a 4 KiB g-stage page stands for its own page only
    if (first_size == `GCR_SIZE_64K && x.size == `GCR_SIZE_4K) x.s1size = `GCR_SIZE_4K;
    global_page = (kind != `GCR_KIND_G) && (mix(key ^ 64'h44 ^ longint'(vpn >> size_shift(first_size))) % 4 == 0);
    h1 = mix(key ^ mix(longint'(vpn >> size_shift(x.size)) ^ (longint'((kind == `GCR_KIND_G || global_page) ? 16'd0 : r.asid) << 40)));
    h2 = mix(h1);
    h3 = mix(h2);
    pick = int'(h1 % 100);
    if (knob_fault_all) x.status = `GCR_ST_AF;
    else if (pick < 4) x.status = `GCR_ST_AF;
    else if (pick < 10) x.status = `GCR_ST_PF;
    else if (pick < 16 && kind != `GCR_KIND_S) x.status = `GCR_ST_GPF;
    else x.status = `GCR_ST_OK;
    x.ppn = h2[43:0];
    if (kind != `GCR_KIND_G) begin
      x.s1perm[`GCR_S1_R] = h3[0];
      x.s1perm[`GCR_S1_W] = h3[1];
      x.s1perm[`GCR_S1_X] = h3[2];
      x.s1perm[`GCR_S1_U] = h3[3];
      x.s1perm[`GCR_S1_G] = global_page;
      x.s1perm[`GCR_S1_A] = h3[7:4] != 0;
      x.s1perm[`GCR_S1_D] = h3[8];
      if (x.s1perm[`GCR_S1_W]) x.s1perm[`GCR_S1_R] = 1'b1;
      if (!x.s1perm[`GCR_S1_R] && !x.s1perm[`GCR_S1_X]) x.s1perm[`GCR_S1_R] = 1'b1;
    end
    if (kind != `GCR_KIND_S) begin
      x.gperm[`GCR_GS_R] = h3[10];
      x.gperm[`GCR_GS_W] = h3[11];
      x.gperm[`GCR_GS_X] = h3[12];
      x.gperm[`GCR_GS_D] = h3[13];
      x.gperm[`GCR_GS_U] = h3[17:14] != 0;
      x.gperm[`GCR_GS_A] = h3[21:18] != 0;
      if (x.gperm[`GCR_GS_W]) x.gperm[`GCR_GS_R] = 1'b1;
      if (!x.gperm[`GCR_GS_R] && !x.gperm[`GCR_GS_X]) x.gperm[`GCR_GS_X] = 1'b1;
    end
    x.gpage = (kind == `GCR_KIND_G) ? vpn : h3[63:17];
    x.impl = (x.status == `GCR_ST_GPF) && h3[22];
    x.abit = x.impl && h3[24] && h3[25];
    x.implw = x.impl && !x.abit && h3[24];
    x.s1valid = (kind == `GCR_KIND_VS) && (x.status != `GCR_ST_GPF || h3[23]);
    if (kind == `GCR_KIND_S && x.status == `GCR_ST_OK) x.s1valid = 1'b1;
    return x;
  endfunction

  // knobs for the l2 model and the drivers
  int knob_req_rate = 100;
  int knob_rsp_ready = 100;
  int knob_grant = 100;
  int knob_retry = 0;
  int knob_delay_min = 5;
  int knob_delay_max = 5;
  int knob_walk = 50;
  int knob_rsp_detach = 0;
  int knob_noise_wake = 0;
  int knob_inflight_wake = 0;
  bit knob_l2_hold = 0;
  bit knob_retry_next = 0;
  bit knob_no_auto_wake = 0;
  bit knob_random_traffic = 0;
  bit knob_random_events = 0;
  int knob_fence_rate = 5;
  int knob_enables = 0;

  // scheduled single-cycle events
  int sched_fence_cycle = -1;
  logic [`GCR_FENCE_W-1:0] sched_fence;
  int sched_slot;
  int sched_grant_cycle = -1;
  int sched_flush_cycle = -1;
  logic [NDOMAINS-1:0] sched_flush;
  int sched_reset_cycle = -1;
  int sched_reset_length = 0;
  logic [`GCR_QUOTA_W-1:0] quota_value[NDOMAINS];

  typedef struct {
    int cycle;
    int bank;
    logic [3:0] dom;
  } wake_t;

  wake_t wake_q[$];

  // requests waiting to be driven
  req_t req_q[$];
  int next_id = 1;

  // reference state
  entry_t cache[$];
  int next_uid = 1;
  int v_state[2];
  int v_tag[2];
  bit v_forced[2];
  // detached by a fence, and detached when the request now offered was first offered
  bit v_detach[2];
  bit v_send_detach[2];
  bit v_fence[2];
  bit v_wake[2];
  bit rsp_pending[2];
  int rsp_due[2];
  logic [L2RSP_W-1:0] rsp_payload[2];
  bit tag_live[256];
  req_t tag_req[256];
  int tag_accept[256];
  logic [XRSP_W-1:0] tag_expect[256][$];
  bit hit_full;
  int hit_tag;
  int held_count;
  bit held_tag[256];

  // constant-time policy and the releases of each mshr, as absolute cycles
  bit ct_en_value[NDOMAINS];
  int ct_dl_value[NDOMAINS];
  bit v_paced[2];
  int v_release[2];
  bit v_shown[2];
  bit v_late[2];
  int v_discards[2];
  logic [XRSP_W-1:0] v_held_word[2];
  int peer_release[2];
  int knob_peer = 0;
  int knob_blocked = 0;

  // Core port as the per-core merge shows it. A response not taken was offered and refused
  // (knob_offer percent of cycles) or passed over for the other l1's. The merge offers a
  // response that it takes, the one it offered and was refused in the cycle before, and a
  // release unless the other l1 holds the port. The plan fixes ready and the offer per cycle.
  int knob_offer = 100;
  logic offer_drive;
  bit plan_ready[int];
  bit plan_offer[int];
  bit plan_blocked[int];

  assign m_rsp_offered = m_rsp_valid
      && (m_rsp_ready || (!m_rsp_blocked && (offer_drive || m_rsp_release)));

  // Fence epoch: broadcasts since reset as the l1 counts them, with its value in each of the
  // last 64 cycles, and the epoch that follows the last mark of each mshr. A walk response
  // is stamped with the count of the cycle in which its fill is taken to have entered s1.
  int tb_epoch = 0;
  int epoch_hist[64];
  int unsigned world_hist[64];
  int v_mark_after[2];
  int knob_s1_cycle = -1;
  int grants_of[int];
  // forced and detach bits of the last grant of each request
  logic [1:0] sent_flags_of[int];
  int cov_fresh_accepted;
  int cov_fresh_discarded;
  int cov_aged_accepted;

  // Responses marked by a fence, per slot, and the translation that each is judged by (none
  // for Bare, M mode and request errors). A hit that could have come from more than one
  // entry keeps each, and a slot whose fence they judge differently is not checked.
  logic [SLOTS-1:0] drain_mark[256];
  logic [SLOTS-1:0] drain_unsure[256];
  logic [SLOTS-1:0] drain_seen[256];
  logic [SLOTS-1:0] drain_unsure_seen[256];
  entry_t tag_translation[256][$];
  bit pend_fence;
  logic [`GCR_FENCE_W-1:0] pend_fence_word;
  logic [SLOTS-1:0] pend_slot;
  bit exp_fault_valid;
  logic [`GCR_FREC_W-1:0] exp_fault_rec;
  bit exp_overrun_valid;
  logic [3:0] exp_overrun_domain;
  bit exp_hold;

  // entry each domain used last, by uid; -1 once unknown or after an invalidation
  int mru[16];

  // lookup taken in the previous cycle, resolved once the mshr outputs are seen
  bit pend_valid;
  int pend_tag;
  int pend_class;
  int pend_cycle;
  entry_t pend_entries[$];

  // outcome log by request id
  int outcome[int];
  int accept_cycle_of[int];
  int answer_cycle_of[int];
  logic [XRSP_W-1:0] answer_of[int];

  // coverage bins that the run must reach
  int cov_cause[4][4];
  int cov_source[2][4];
  int cov_sum[2];
  int cov_mxr[2];
  int cov_gmxr[2];
  int cov_class[4];
  int cov_stale_offset[7];
  int cov_retry_latched;
  int cov_retry_waited;
  int cov_forced_hit;
  int cov_forced_l2;
  int cov_hit_reason[6];
  int cov_rsp_reason[6];
  int cov_final_ad[2][2];
  int cov_ad_fault_off[2][2];
  int cov_implw;
  int cov_private_on_miss;
  int cov_replace_larger;
  int cov_replace_equal;
  int cov_napot_over;
  int cov_nru_same_cycle;
  int cov_fence[4][8];
  int cov_domain_flush;
  int cov_reset_traffic;
  int cov_first_after_reset;
  int cov_replace_smaller;
  int cov_napot_replace;
  int cov_napot_hit;
  int cov_napot_fence_other;
  int cov_napot_s1_own_page;
  int cov_quota_zero;
  int cov_replace;
  int cov_held_full;
  int cov_third_blocked;
  int cov_address[6];
  int cov_bare[3];
  int cov_global_kept;
  int cov_global_removed;
  int cov_mru_kept;
  int cov_ct_ontime;
  int cov_ct_late;
  int cov_ct_shown_pending;
  int cov_ct_port_blocked;
  int cov_ct_collision;
  int cov_ct_release_next;
  int cov_ct_refetch;
  int cov_ct_l2_hit;
  int cov_drain;
  int cov_drain_hit_at_fence;
  int cov_drain_release;
  int cov_drain_release_unshown;
  int cov_hold_end[2];
  int cov_hold;
  int cov_fault_record;
  int cov_gmxr_kept_apart;
  int cov_s1_before_bus_error;
  int cov_detach_sent;
  int cov_detach_rose;
  int cov_detach_grant_at_mark;
  int cov_detach_unfilled;
  int cov_rsp_detach_unfilled;
  int cov_hit_256t;
  int cov_gpa_high;
  int cov_passed_over;
  int cov_release_after_pass[2];
  int cov_overruns;

  // drive state
  bit req_driving;
  req_t req_current;
  int reset_countdown;
  int last_reset_end = -10;
  int last_fence_cycle = -100;

  // a request sent detached is forced as well
  function automatic bit sent_forced(int m);
    return v_forced[m] || v_send_detach[m];
  endfunction

  function automatic void reset_model();
    cache.delete();
    for (int m = 0; m < 2; m++) begin
      v_state[m] = ST_IDLE;
      v_forced[m] = 0;
      v_detach[m] = 0;
      v_send_detach[m] = 0;
      v_fence[m] = 0;
      v_wake[m] = 0;
      rsp_pending[m] = 0;
      v_paced[m] = 0;
      v_shown[m] = 0;
      v_late[m] = 0;
      v_discards[m] = 0;
    end
    exp_fault_valid = 0;
    exp_overrun_valid = 0;
    exp_hold = 0;
    for (int t = 0; t < 256; t++) begin
      if (tag_live[t]) outcome[int'(tag_req[t].id)] = OUT_NONE;
      tag_live[t] = 0;
      held_tag[t] = 0;
      drain_mark[t] = 0;
      drain_unsure[t] = 0;
      drain_seen[t] = 0;
      drain_unsure_seen[t] = 0;
      tag_translation[t].delete();
      tag_expect[t].delete();
    end
    hit_full = 0;
    held_count = 0;
    for (int d = 0; d < 16; d++) mru[d] = -1;
    pend_valid = 0;
    pend_entries.delete();
    wake_q.delete();
  endfunction

  // A/D failures that became faults: final private walks, and enables off (stage, access)
  function automatic void cover_final(req_t r, xres_t x, logic [XRSP_W-1:0] value, bit final_walk);
    bit store;
    store = r.acc == `GCR_ACC_STORE;
    if (value[`GCR_XRSP_IMPLW]) cov_implw++;
    if (x.status != `GCR_ST_OK || !value[`GCR_XRSP_FAULT]) return;
    if (first_checked(r) && !first_stage_allows(r, x.s1perm)) begin
      if (!first_needs_ad(r, x.s1perm)) return;
      if (final_walk) cov_final_ad[0][store]++;
      else if (!r.adue) cov_ad_fault_off[0][store]++;
    end else if (gstage_checked(r) && !gstage_allows(r, x.gperm) && gstage_needs_ad(r, x.gperm)) begin
      if (final_walk) cov_final_ad[1][store]++;
      else if (!r.gadue) cov_ad_fault_off[1][store]++;
    end
  endfunction

  // coverage of the permission rules that decided a result
  function automatic void cover_result(req_t r, xres_t x, logic [XRSP_W-1:0] rsp, int source);
    int fault_kind;
    if (!rsp[`GCR_XRSP_FAULT]) fault_kind = 0;
    else if (rsp[`GCR_XRSP_CAUSE] == cause_of(r.acc, 0)) fault_kind = 1;
    else if (rsp[`GCR_XRSP_CAUSE] == cause_of(r.acc, 1)) fault_kind = 2;
    else fault_kind = 3;
    cov_cause[r.acc][fault_kind]++;
    cov_source[source][fault_kind]++;
    if (x.status != `GCR_ST_OK) return;
    if (first_checked(r) && r.priv == `GCR_PRIV_S && r.acc != `GCR_ACC_FETCH && x.s1perm[`GCR_S1_U]
        && x.s1perm[`GCR_S1_A]) begin
      cov_sum[r.sum]++;
    end
    if (first_checked(r) && r.acc == `GCR_ACC_LOAD && !x.s1perm[`GCR_S1_R] && x.s1perm[`GCR_S1_X]) begin
      cov_mxr[r.mxr]++;
    end
    if (gstage_checked(r) && r.acc == `GCR_ACC_LOAD && !x.gperm[`GCR_GS_R] && x.gperm[`GCR_GS_X]
        && x.gperm[`GCR_GS_U] && x.gperm[`GCR_GS_A]) begin
      cov_gmxr[r.gmxr]++;
    end
  endfunction

  // Reference fill with the quota rule; only what is certain is kept as certain. The newest
  // fill wins: every colliding entry leaves, whatever its size, and the fill takes the place
  // of one of them.
  function automatic void reference_fill(req_t r, xres_t x, int now, logic [NDOMAINS-1:0] flushed,
                                         logic [`GCR_QUOTA_W-1:0] domain_quota);
    entry_t fresh;
    int own_present;
    int own_all;
    int total_all;
    int total_present;
    bit collide_present;
    bit sure_free;
    bit replace_possible;
    bit insert_sure;
    bit insert_possible;
    if (domain_quota == 0) begin
      cov_quota_zero++;
      return;
    end
    if (flushed[r.dom]) return;
    fresh.uid = next_uid++;
    fresh.kind = kind_of(r);
    fresh.dom = r.dom;
    fresh.vmid = r.vmid;
    fresh.asid = r.asid;
    fresh.g = x.s1perm[`GCR_S1_G];
    fresh.gmxr = gstage_checked(r) && r.gmxr;
    fresh.vpn = r.va[58:12];
    fresh.size = x.size;
    fresh.s1size = x.s1size;
    fresh.xres = x;
    fresh.maybe = 0;
    fresh.maybe_cycle = now;
    own_present = 0;
    own_all = 0;
    total_all = 0;
    total_present = 0;
    collide_present = 0;
    foreach (cache[i]) begin
      total_all++;
      if (!cache[i].maybe) total_present++;
      if (cache[i].dom == r.dom) begin
        own_all++;
        if (!cache[i].maybe) own_present++;
      end
      if (entries_collide(cache[i], fresh) && !cache[i].maybe) begin
        collide_present = 1;
        if (cache[i].size > fresh.size) begin
          cov_replace_larger++;
          if (cache[i].size == `GCR_SIZE_64K && fresh.size == `GCR_SIZE_4K) cov_napot_over++;
        end else if (cache[i].size == fresh.size) begin
          cov_replace_equal++;
        end else begin
          cov_replace_smaller++;
          if (fresh.size == `GCR_SIZE_64K) cov_napot_replace++;
        end
      end
    end

    // a colliding entry, if present, is cleared or written over; none outlives the fill
    for (int i = cache.size() - 1; i >= 0; i--) begin
      if (entries_collide(cache[i], fresh)) cache.delete(i);
    end

    // an entry surely present takes the fill, and nothing else is evicted
    if (collide_present) begin
      cache.push_back(fresh);
      mru[r.dom] = fresh.uid;
      return;
    end

    sure_free = own_all < int'(domain_quota) && total_all < L1_ENTRIES;
    replace_possible = !sure_free && own_all > 0;
    insert_sure = sure_free || own_present > 0;
    insert_possible = sure_free || own_all > 0
                   || (own_present < int'(domain_quota) && total_present < L1_ENTRIES);
    if (replace_possible) begin
      cov_replace++;
      foreach (cache[i]) begin
        // the entry used last survives while the domain surely holds another
        if (cache[i].uid == mru[r.dom] && !cache[i].maybe && own_present >= 2) begin
          cov_mru_kept++;
        end else if (cache[i].dom == r.dom) begin
          cache[i].maybe = 1;
          cache[i].maybe_cycle = now;
        end
      end
    end
    if (insert_possible) begin
      fresh.maybe = !insert_sure;
      cache.push_back(fresh);
      mru[r.dom] = insert_sure ? fresh.uid : -1;
    end
  endfunction

  function automatic void remove_uid(int uid);
    for (int i = 0; i < cache.size(); i++) begin
      if (cache[i].uid == uid) begin
        cache.delete(i);
        return;
      end
    end
  endfunction

  function automatic void confirm_uid(int uid, int lookup_cycle);
    foreach (cache[i]) begin
      if (cache[i].uid == uid && cache[i].maybe_cycle < lookup_cycle) cache[i].maybe = 0;
    end
  endfunction

  // full count of broadcasts before the s1 cycle of a walk response, from its stamp
  function automatic int s1_count_of(logic [L2RSP_W-1:0] rsp);
    return tb_epoch - int'(6'(6'(tb_epoch) - rsp[`GCR_L2RSP_EPOCH]));
  endfunction

  // predicted action on an l2 response: 0 free, 1 resend, 2 wait, 3 resend forced
  function automatic int response_action(int m, logic [L2RSP_W-1:0] rsp, bit fence_now, bit wake_now);
    xres_t x;
    if (rsp[`GCR_L2RSP_RETRY]) return (v_wake[m] || wake_now) ? 1 : 2;
    if (fence_now) return 1;
    // a marked mshr keeps only a fill that entered its bank after the last mark
    if (v_fence[m]) begin
      if (!rsp[`GCR_L2RSP_WALK] || s1_count_of(rsp) < v_mark_after[m]) return 1;
    end
    x = xres_t'(rsp[`GCR_L2RSP_XRES]);
    if (resend_reason(tag_req[v_tag[m]], x, rsp[`GCR_L2RSP_WALK],
                      private_of(tag_req[v_tag[m]], sent_forced(m), v_paced[m])) != RS_NONE) begin
      return 3;
    end
    return 0;
  endfunction

  function automatic bit wake_hits(int m, logic [`GCR_NBANKS-1:0] wake_valid,
                                   logic [`GCR_NBANKS*`GCR_DOM_W-1:0] wake_domain);
    req_t r;
    r = tag_req[v_tag[m]];
    return wake_valid[r.bank] && wake_domain[r.bank*4+:4] == r.dom;
  endfunction

  // A private walk sets what its enables allow, or gives up with an update retry; an
  // ordinary one returns the bits as read. Directed tests give a private walk's result
  // of a page in world_private.
  int knob_uretry = 0;
  bit knob_update = 0;
  xres_t world_private[string];
  int private_retries[string];

  // A walk's result is drawn at its grant and read again at its response from the page
  // tables of its s1 cycle; an update retry is decided once, at the grant.
  function automatic xres_t l2_view(int m, xres_t x, bit walk, bit at_grant);
    req_t r;
    r = tag_req[v_tag[m]];
    if (!walk || !private_of(r, sent_forced(m), v_paced[m])) return x;
    if (at_grant && private_retries.exists(page_key(r)) && private_retries[page_key(r)] > 0) begin
      private_retries[page_key(r)]--;
      x.uretry = 1'b1;
      return x;
    end
    if (world_private.exists(page_key(r))) return world_private[page_key(r)];
    if (!knob_update) return x;
    if (at_grant && chance(knob_uretry)) begin
      x.uretry = 1'b1;
      return x;
    end
    if (x.status == `GCR_ST_GPF && x.abit && r.gadue) begin
      x.status = `GCR_ST_OK;
      x.abit = 1'b0;
      x.impl = 1'b0;
      x.s1valid = kind_of(r) != `GCR_KIND_G;
    end
    if ((x.status == `GCR_ST_OK || x.s1valid) && r.adue && first_needs_ad(r, x.s1perm)) begin
      x.s1perm[`GCR_S1_A] = 1'b1;
      if (r.acc == `GCR_ACC_STORE) x.s1perm[`GCR_S1_D] = 1'b1;
    end
    if (x.status == `GCR_ST_OK && r.gadue && gstage_needs_ad(r, x.gperm)) begin
      x.gperm[`GCR_GS_A] = 1'b1;
      if (r.acc == `GCR_ACC_STORE) x.gperm[`GCR_GS_D] = 1'b1;
    end
    return x;
  endfunction

  // l2 model: answer to a granted request
  function automatic logic [L2RSP_W-1:0] l2_answer(int m);
    logic [L2RSP_W-1:0] rsp;
    xres_t x;
    bit walk;
    rsp = '0;
    if (knob_retry_next || chance(knob_retry)) begin
      knob_retry_next = 0;
      rsp[`GCR_L2RSP_RETRY] = 1'b1;
      rsp[`GCR_L2RSP_XRES] = XRES_W'(rnd64());
      return rsp;
    end
    x = world_lookup(tag_req[v_tag[m]]);
    walk = sent_forced(m) || x.status != `GCR_ST_OK || chance(knob_walk);
    x = l2_view(m, x, walk, 1'b1);
    if (!walk) x.gpage = 47'(rnd64());
    rsp[`GCR_L2RSP_XRES] = pack_xres(x);
    rsp[`GCR_L2RSP_WALK] = walk;
    // the l2 answers a detached request detached, and detaches other work of its own
    rsp[`GCR_L2RSP_DETACH] = v_send_detach[m] || chance(knob_rsp_detach);
    return rsp;
  endfunction

  // sampled signals of the cycle that just ended
  logic                              p_rst;
  logic                              p_req_valid;
  logic                              p_req_ready;
  req_t                              p_req;
  logic                              p_rsp_valid;
  logic                              p_rsp_ready;
  logic                              p_rsp_offered;
  logic [XRSP_W-1:0]                 p_rsp;
  logic [1:0]                        p_l2req_valid;
  logic [1:0]                        p_l2req_ready;
  logic [`GCR_MSHRS*L2REQ_W-1:0]     p_l2req;
  logic                              p_l2rsp_valid;
  logic                              p_l2rsp_mshr;
  logic [L2RSP_W-1:0]                p_l2rsp;
  logic [`GCR_NBANKS-1:0]            p_wake_valid;
  logic [`GCR_NBANKS*`GCR_DOM_W-1:0] p_wake_domain;
  logic                              p_fence_valid;
  logic [`GCR_FENCE_W-1:0]           p_fence;
  logic [SLOTS-1:0]                  p_slot;
  logic                              p_flush_valid;
  logic [NDOMAINS-1:0]               p_flush;
  logic [NDOMAINS*`GCR_QUOTA_W-1:0]  p_quota;
  logic [NDOMAINS-1:0]               p_ct_enable;
  logic [NDOMAINS*`GCR_CT_DL_W-1:0]  p_ct_deadline;
  logic                              p_blocked;
  logic                              p_release;
  logic [1:0]                        p_peer_pending;
  logic [2*`GCR_CT_DL_W-1:0]         p_peer_remain;
  logic [1:0]                        p_pending;
  logic [2*`GCR_CT_DL_W-1:0]         p_remain;
  logic [SLOTS-1:0]                  p_drain;
  logic                              p_hold;
  logic                              p_fault_valid;
  logic [`GCR_FREC_W-1:0]            p_fault_rec;
  logic                              p_overrun_valid;
  logic [3:0]                        p_overrun_domain;
  bit                                prev_out_hold = 0;
  int                                prev_passed = -1;
  int                                stale_offset_probe = -100;
  bit                                paced_domain_at_accept;
  int                                release_at_accept;

  // policy of a domain as sampled in this cycle
  function automatic bit paced_domain(logic [3:0] dom);
    return int'(dom) < NDOMAINS && p_ct_enable[int'(dom)];
  endfunction

  function automatic int deadline_of(logic [3:0] dom);
    if (int'(dom) >= NDOMAINS) return 0;
    return int'(p_ct_deadline[int'(dom)*`GCR_CT_DL_W+:`GCR_CT_DL_W]);
  endfunction

  // cycles from now to each pending release of the core, own mshrs first, -1 when none
  function automatic void pending_releases(output int left[4]);
    for (int m = 0; m < 2; m++) begin
      left[m] = -1;
      if (v_paced[m] && v_state[m] != ST_IDLE && !v_shown[m]) begin
        left[m] = (v_release[m] > cycle) ? v_release[m] - cycle : 0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      left[2+k] = p_peer_pending[k] ? int'(p_peer_remain[k*`GCR_CT_DL_W+:`GCR_CT_DL_W]) : -1;
    end
  endfunction

  function automatic int hold_due_mshr();
    for (int m = 0; m < 2; m++) begin
      if (v_state[m] == ST_HOLD && cycle >= v_release[m]) return m;
    end
    return -1;
  endfunction

  // Placement and replacement marks of the CAM, for directed runs of 4 KiB kind S pages
  // from reset. Each entry holds a mark; a hit marks its entry in the cycle after the
  // lookup and a fill marks its target. Once every valid entry of a domain is marked, the
  // domain's other marks are cleared, keeping the fill's when the fill and a hit of the
  // domain land together. A fill takes its duplicate, else the first free entry under
  // quota, else the first own entry neither marked nor hit in that cycle, else the first
  // own entry not hit, else the first own entry.
  bit nru_on = 0;
  bit nru_valid[64];
  logic [3:0] nru_dom[64];
  logic [46:0] nru_vpn[64];
  bit nru_mark[64];
  int nru_touch = -1;
  int nru_touch_next;
  bit nru_fill;
  logic [3:0] nru_fill_dom;
  logic [46:0] nru_fill_vpn;

  function automatic void nru_reset();
    for (int i = 0; i < 64; i++) begin
      nru_valid[i] = 0;
      nru_mark[i] = 0;
    end
    nru_touch = -1;
  endfunction

  function automatic int nru_find(logic [3:0] dom, logic [46:0] vpn);
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (nru_valid[i] && nru_dom[i] == dom && nru_vpn[i] == vpn) return i;
    end
    return -1;
  endfunction

  function automatic void nru_compare();
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (dut.u_cam.valid_reg[i] != nru_valid[i]) begin
        fail($sformatf("entry %0d valid %0b, mark model %0b", i, dut.u_cam.valid_reg[i], nru_valid[i]));
      end else if (nru_valid[i]) begin
        if (dut.u_cam.vpn_reg[i] != nru_vpn[i]) fail($sformatf("entry %0d holds page %h, mark model %h", i,
                                                               dut.u_cam.vpn_reg[i], nru_vpn[i]));
        if (dut.u_cam.referenced_reg[i] != nru_mark[i]) begin
          fail($sformatf("entry %0d mark %0b, mark model %0b", i, dut.u_cam.referenced_reg[i], nru_mark[i]));
        end
      end
    end
  endfunction

  function automatic void nru_close(logic [3:0] dom, int keep);
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (nru_valid[i] && nru_dom[i] == dom && !nru_mark[i]) return;
    end
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (nru_valid[i] && nru_dom[i] == dom && i != keep) nru_mark[i] = 0;
    end
  endfunction

  function automatic void nru_step();
    int target;
    int own;
    int unmarked;
    int quota_now;
    int touch;
    touch = nru_touch;
    target = -1;
    if (nru_fill) begin
      own = 0;
      unmarked = 0;
      for (int i = 0; i < L1_ENTRIES; i++) begin
        if (nru_valid[i] && nru_dom[i] == nru_fill_dom) begin
          own++;
          if (!nru_mark[i]) unmarked++;
        end
      end
      if (touch >= 0 && nru_dom[touch] == nru_fill_dom && unmarked >= 2) cov_nru_same_cycle++;
      quota_now = int'(p_quota[int'(nru_fill_dom)*`GCR_QUOTA_W+:`GCR_QUOTA_W]);
      target = nru_find(nru_fill_dom, nru_fill_vpn);
      if (target < 0 && own < quota_now) begin
        for (int i = L1_ENTRIES - 1; i >= 0; i--) if (!nru_valid[i]) target = i;
      end
      if (target < 0) begin
        for (int pass = 0; pass < 3 && target < 0; pass++) begin
          for (int i = L1_ENTRIES - 1; i >= 0; i--) begin
            if (nru_valid[i] && nru_dom[i] == nru_fill_dom && (pass == 2 || i != touch)
                && (pass != 0 || !nru_mark[i])) begin
              target = i;
            end
          end
        end
      end
      if (quota_now == 0) target = -1;
    end
    if (target >= 0) begin
      nru_valid[target] = 1;
      nru_dom[target] = nru_fill_dom;
      nru_vpn[target] = nru_fill_vpn;
      nru_mark[target] = 1;
    end
    if (touch >= 0 && nru_valid[touch]) nru_mark[touch] = 1;
    if (target >= 0) nru_close(nru_fill_dom, target);
    if (touch >= 0 && nru_valid[touch] && !(target >= 0 && nru_dom[touch] == nru_fill_dom)) begin
      nru_close(nru_dom[touch], touch);
    end
  endfunction

  // one model step per clock edge
  task automatic model_step();
    int action;
    int m_rsp_target;
    bit fence_now;
    bit any_free;
    int busy;
    bit draining;
    bit expect_ready;
    logic [L2REQ_W-1:0] seen_req;
    logic [`GCR_PACC_W-1:0] seen_access;
    logic [NDOMAINS-1:0] flushed_now;
    bit pace_block;
    int left[4];

    if (p_rst) begin
      if (p_req_ready) fail("request ready during reset");
      reset_model();
      nru_reset();
      return;
    end
    if (nru_on) nru_compare();
    nru_fill = 0;
    nru_touch_next = -1;

    // registered event outputs predicted in the previous step
    if (p_fault_valid != exp_fault_valid) begin
      fail($sformatf("fault record valid %0b, expected %0b", p_fault_valid, exp_fault_valid));
    end else if (exp_fault_valid && p_fault_rec !== exp_fault_rec) begin
      fail($sformatf("fault record %h, expected %h", p_fault_rec, exp_fault_rec));
    end
    if (p_overrun_valid != exp_overrun_valid) begin
      fail($sformatf("overrun %0b, expected %0b", p_overrun_valid, exp_overrun_valid));
    end else if (exp_overrun_valid && p_overrun_domain != exp_overrun_domain) begin
      fail($sformatf("overrun domain %0d, expected %0d", p_overrun_domain, exp_overrun_domain));
    end
    if (p_overrun_valid) cov_overruns++;
    if (p_hold != exp_hold) fail($sformatf("fence hold %0b, expected %0b", p_hold, exp_hold));
    if (p_hold) cov_hold++;
    exp_fault_valid = 0;
    exp_overrun_valid = 0;

    fence_now = p_fence_valid;
    flushed_now = p_flush_valid ? p_flush : '0;

    // lookup of the previous cycle: did it take an mshr?
    if (pend_valid) begin
      req_t r;
      int found;
      int which;
      r = tag_req[pend_tag];
      found = 0;
      which = 0;
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_IDLE && p_l2req_valid[m]) begin
          found++;
          which = m;
        end
      end
      if (found > 1) fail("one request took two mshrs");
      if (pend_class != CL_LOOKUP) begin
        xres_t none;
        none = '0;
        none.status = `GCR_ST_AF;
        if (found != 0) fail($sformatf("tag %0d needs no lookup but took an mshr", pend_tag));
        found = 0;
        hit_full = 1;
        hit_tag = pend_tag;
        drain_mark[pend_tag] = '0;
        drain_unsure[pend_tag] = '0;
        tag_translation[pend_tag].delete();
        if (pend_class == CL_ADDRESS) tag_translation[pend_tag].push_back(held_entry(r, none, 1));
        if (pend_fence) judge_held(pend_tag, pend_fence_word, pend_slot);
        outcome[int'(r.id)] = OUT_IMMEDIATE;
        cover_result(r, none, tag_expect[pend_tag][0], 0);
      end else if (found == 0) begin
        entry_t consistent[$];
        tag_translation[pend_tag].delete();
        foreach (pend_entries[i]) begin
          bit needs_gpa;
          logic [XRSP_W-1:0] value;
          value = translated_result(r, pend_entries[i].xres, needs_gpa);
          if (resend_reason(r, pend_entries[i].xres, 0, 0) == RS_NONE) begin
            consistent.push_back(pend_entries[i]);
            tag_translation[pend_tag].push_back(
                held_entry(r, pend_entries[i].xres, value[`GCR_XRSP_FAULT]));
            tag_expect[pend_tag].push_back(value);
            cover_result(r, pend_entries[i].xres, value, 0);
          end else if (!pend_entries[i].maybe) begin
            fail($sformatf("tag %0d hit a present entry needing a forced walk but took no mshr", pend_tag));
          end
        end
        if (consistent.size() == 0) begin
          fail($sformatf("tag %0d hit without a matching reference entry", pend_tag));
          tag_expect[pend_tag].push_back('x);
        end
        mru[r.dom] = (consistent.size() == 1) ? consistent[0].uid : -1;
        if (consistent.size() == 1) begin
          if (consistent[0].size == `GCR_SIZE_64K) cov_napot_hit++;
          if (consistent[0].size == `GCR_SIZE_256T) cov_hit_256t++;
          confirm_uid(consistent[0].uid, pend_cycle);
          foreach (pend_entries[i]) begin
            if (pend_entries[i].uid != consistent[0].uid) remove_uid(pend_entries[i].uid);
          end
        end
        hit_full = 1;
        hit_tag = pend_tag;
        drain_mark[pend_tag] = '0;
        drain_unsure[pend_tag] = '0;
        if (pend_fence) judge_held(pend_tag, pend_fence_word, pend_slot);
        if (pend_fence) cov_drain_hit_at_fence++;
        outcome[int'(r.id)] = OUT_HIT;
      end else begin
        bit forced;
        seen_req = p_l2req[which*L2REQ_W+:L2REQ_W];
        forced = seen_req[`GCR_L2REQ_FORCED];
        // a fence that marks the new mshr in this cycle raises its forced bit as well, so the
        // lookup's own decision is read from the mshr
        if (fence_now && fence_reaches(r, p_fence)) forced = dut.mshr_forced_reg[which];
        if (forced) begin
          int count;
          int only_uid;
          int only_reason;
          bit only_gstage_ad;
          count = 0;
          only_uid = 0;
          only_reason = RS_NONE;
          only_gstage_ad = 0;
          foreach (pend_entries[i]) begin
            bit needs_gpa;
            logic [XRSP_W-1:0] value;
            value = translated_result(r, pend_entries[i].xres, needs_gpa);
            if (resend_reason(r, pend_entries[i].xres, 0, 0) != RS_NONE) begin
              count++;
              only_uid = pend_entries[i].uid;
              only_reason = resend_reason(r, pend_entries[i].xres, 0, 0);
              only_gstage_ad = r.gadue && gstage_needs_ad(r, pend_entries[i].xres.gperm);
            end else if (!pend_entries[i].maybe) begin
              fail($sformatf("tag %0d forced a walk on a present entry that passes", pend_tag));
            end
          end
          if (count == 0) fail($sformatf("tag %0d forced a walk without a failing entry", pend_tag));
          mru[r.dom] = (count == 1) ? only_uid : -1;
          if (count == 1) begin
            // a g-stage failure on a hit is walked again whatever its reason
            if (only_reason == RS_GSTAGE_GPA && only_gstage_ad) cov_hit_reason[RS_GSTAGE_AD]++;
            else cov_hit_reason[only_reason]++;
            confirm_uid(only_uid, pend_cycle);
            foreach (pend_entries[i]) begin
              if (pend_entries[i].uid != only_uid) remove_uid(pend_entries[i].uid);
            end
          end
          cov_forced_hit++;
          outcome[int'(r.id)] = OUT_FORCED;
        end else begin
          foreach (pend_entries[i]) begin
            if (!pend_entries[i].maybe) begin
              fail($sformatf("tag %0d missed a present entry uid %0d dom %0d vpn %h size %0d mru %0d",
                             pend_tag, pend_entries[i].uid, pend_entries[i].dom, pend_entries[i].vpn,
                             pend_entries[i].size, mru[pend_entries[i].dom]));
            end
            remove_uid(pend_entries[i].uid);
          end
          outcome[int'(r.id)] = OUT_MISS;
        end
        v_state[which] = ST_SEND;
        v_tag[which] = pend_tag;
        v_forced[which] = forced;
        v_detach[which] = 0;
        v_send_detach[which] = 0;
        v_fence[which] = 0;
        v_wake[which] = 0;
        v_paced[which] = paced_domain_at_accept;
        v_release[which] = release_at_accept;
        v_shown[which] = 0;
        v_late[which] = 0;
        v_discards[which] = 0;
      end
      // a response that sits alone goes out the cycle after acceptance
      if (found == 0 && held_count == 0 && hold_due_mshr() < 0 && !prev_out_hold) begin
        if (!p_rsp_valid || p_rsp[`GCR_XRSP_TAG] != 8'(pend_tag)) begin
          fail($sformatf("tag %0d not presented the cycle after acceptance", pend_tag));
        end
      end
      pend_valid = 0;
      pend_entries.delete();
    end

    // Fence drain: a slot's bit is high while a response marked for it is on its way to the
    // core, from the second cycle after the broadcast, so the marks are read as they stood
    // one step earlier.
    begin
      logic [SLOTS-1:0] marked;
      logic [SLOTS-1:0] unsure;
      marked = '0;
      unsure = '0;
      if (hit_full) begin
        marked |= drain_seen[hit_tag];
        unsure |= drain_unsure_seen[hit_tag];
      end
      for (int t = 0; t < 256; t++) begin
        if (held_tag[t]) begin
          marked |= drain_seen[t];
          unsure |= drain_unsure_seen[t];
        end
      end
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_HOLD && cycle >= v_release[m]) begin
          marked |= drain_seen[v_tag[m]];
          unsure |= drain_unsure_seen[v_tag[m]];
          if (drain_seen[v_tag[m]] != '0 && v_shown[m]) cov_drain_release++;
          if (drain_seen[v_tag[m]] != '0 && !v_shown[m]) cov_drain_release_unshown++;
        end
      end
      if ((p_drain & ~unsure) != (marked & ~unsure)) begin
        fail($sformatf("fence drain %h, expected %h", p_drain, marked));
      end
      if (p_drain != '0) cov_drain++;
      for (int t = 0; t < 256; t++) begin
        drain_seen[t] = drain_mark[t];
        drain_unsure_seen[t] = drain_unsure[t];
      end
    end

    // mshr request outputs
    for (int m = 0; m < 2; m++) begin
      if (p_l2req_valid[m] != (v_state[m] == ST_SEND)) begin
        fail($sformatf("mshr %0d valid %0b, expected state %0d", m, p_l2req_valid[m], v_state[m]));
      end
      if (p_l2req_valid[m] && v_state[m] == ST_SEND) begin
        seen_req = p_l2req[m*L2REQ_W+:L2REQ_W];
        // a waiting request takes the detach in the cycle of its mark
        if (fence_now && fence_reaches(tag_req[v_tag[m]], p_fence) && !v_send_detach[m]) begin
          v_send_detach[m] = 1;
          cov_detach_rose++;
          if (p_l2req_ready[m]) cov_detach_grant_at_mark++;
        end
        if (p_l2req_ready[m] && !sent_forced(m) && private_of(tag_req[v_tag[m]], 0, v_paced[m])) cov_private_on_miss++;
        if (p_l2req_ready[m] && v_send_detach[m]) cov_detach_sent++;
        if (seen_req != expected_l2req(tag_req[v_tag[m]], v_forced[m], v_paced[m], v_send_detach[m], m)) begin
          fail($sformatf("mshr %0d request %h, expected %h", m, seen_req,
                         expected_l2req(tag_req[v_tag[m]], v_forced[m], v_paced[m], v_send_detach[m], m)));
        end
      end
    end

    // a fence detaches every busy mshr whose context it matches, until its next request
    for (int m = 0; m < 2; m++) begin
      if (fence_now && v_state[m] != ST_IDLE && fence_reaches(tag_req[v_tag[m]], p_fence)) v_detach[m] = 1;
    end

    // releases offered to the other l1: paced, busy and not yet offered, with the cycles left
    pending_releases(left);
    for (int m = 0; m < 2; m++) begin
      if (p_pending[m] != (left[m] >= 0)) begin
        fail($sformatf("mshr %0d pending release %0b, expected %0b (state %0d paced %0b shown %0b)",
                       m, p_pending[m], left[m] >= 0, v_state[m], v_paced[m], v_shown[m]));
      end else if (left[m] >= 0 && int'(p_remain[m*`GCR_CT_DL_W+:`GCR_CT_DL_W]) != left[m]) begin
        fail($sformatf("mshr %0d release in %0d cycles, expected %0d", m,
                       p_remain[m*`GCR_CT_DL_W+:`GCR_CT_DL_W], left[m]));
      end
      if (v_shown[m] && v_state[m] == ST_HOLD) cov_ct_shown_pending++;
    end

    // l2 response action
    action = -1;
    m_rsp_target = int'(p_l2rsp_mshr);
    if (p_l2rsp_valid) begin
      if (v_state[m_rsp_target] != ST_FLIGHT) begin
        fail("testbench sent a response to an mshr without a request");
      end else begin
        action = response_action(m_rsp_target, p_l2rsp,
                                 fence_now && fence_reaches(tag_req[v_tag[m_rsp_target]], p_fence),
                                 wake_hits(m_rsp_target, p_wake_valid, p_wake_domain));
        if (v_fence[m_rsp_target] && p_l2rsp[`GCR_L2RSP_WALK] && !p_l2rsp[`GCR_L2RSP_RETRY]) begin
          if (action == 1) cov_fresh_discarded++;
          else if (action == 0) begin
            cov_fresh_accepted++;
            if (tb_epoch - v_mark_after[m_rsp_target] >= 32) cov_aged_accepted++;
          end
        end
      end
    end

    // request ready from the reference state
    any_free = 0;
    busy = 0;
    for (int m = 0; m < 2; m++) begin
      if (v_state[m] == ST_IDLE) any_free = 1;
      else busy++;
    end
    if (action == 0 && !(v_paced[m_rsp_target] && p_l2rsp[`GCR_L2RSP_WALK])) any_free = 1;
    draining = hit_full && p_rsp_valid && p_rsp_ready && p_rsp[`GCR_XRSP_TAG] == 8'(hit_tag);
    pending_releases(left);
    pace_block = 0;
    for (int k = 0; k < 4; k++) begin
      if (left[k] == 1) begin
        pace_block = 1;
        if (p_req_valid) cov_ct_release_next++;
      end
      if (left[k] > 0 && paced_domain(p_req.dom) && left[k] == deadline_of(p_req.dom)) begin
        pace_block = 1;
        if (p_req_valid) cov_ct_collision++;
      end
    end
    expect_ready = any_free && (busy + held_count < 3) && (!hit_full || draining) && !pace_block;
    if (p_req_ready != expect_ready) begin
      fail($sformatf("request ready %0b, expected %0b (busy %0d held %0d hit %0b)", p_req_ready,
                     expect_ready, busy, held_count, hit_full));
    end
    if (busy == 2 && p_req_valid && !p_req_ready) cov_third_blocked++;
    if (busy + held_count == 3 && held_count > 0) cov_held_full++;
    if (p_rsp_valid && !p_rsp_offered) cov_passed_over++;
    if (p_rsp_valid != (hit_full || held_count > 0 || hold_due_mshr() >= 0)) begin
      fail($sformatf("response valid %0b with hit %0b held %0d", p_rsp_valid, hit_full, held_count));
    end

    // constant-time releases: never early, exactly in the release cycle unless the port was
    // held, and an overrun for any release offered late or while the core port was blocked
    for (int m = 0; m < 2; m++) begin
      if (v_state[m] == ST_HOLD && !v_shown[m] && cycle == v_release[m] && !prev_out_hold) begin
        if (!p_rsp_valid || p_rsp[`GCR_XRSP_TAG] != 8'(v_tag[m])) begin
          fail($sformatf("tag %0d not presented in its release cycle", v_tag[m]));
        end
      end
    end
    begin
      bit release_first;
      release_first = 0;
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_HOLD && p_rsp_valid && p_rsp[`GCR_XRSP_TAG] == 8'(v_tag[m])) begin
          if (cycle < v_release[m]) fail($sformatf("tag %0d released early", v_tag[m]));
          if (!v_shown[m]) begin
            bit late;
            late = cycle != v_release[m] || p_blocked;
            release_first = cycle == v_release[m];
            if (p_rsp !== v_held_word[m]) fail($sformatf("tag %0d released with another word", v_tag[m]));
            // the overrun is raised once the late response leaves the port
            v_late[m] = late;
            if (cycle != v_release[m]) cov_ct_late++;
            else if (p_blocked) cov_ct_port_blocked++;
            else cov_ct_ontime++;
            if (cycle == v_release[m] && !p_blocked && prev_passed >= 0) cov_release_after_pass[prev_passed]++;
            v_shown[m] = 1;
          end
        end
      end
      if (p_release != release_first) fail($sformatf("release flag %0b, expected %0b", p_release, release_first));
    end

    // response to the core
    if (p_rsp_valid && p_rsp_ready) begin
      int t;
      bit matched;
      t = int'(p_rsp[`GCR_XRSP_TAG]);
      if (!tag_live[t]) begin
        fail($sformatf("response for tag %0d that is not outstanding", t));
      end else begin
        matched = 0;
        for (int i = 0; i < tag_expect[t].size(); i++) begin
          if (tag_expect[t][i] === p_rsp) matched = 1;
        end
        if (!matched) begin
          fail($sformatf("tag %0d response %h, expected %h (of %0d)", t, p_rsp,
                         tag_expect[t].size() > 0 ? tag_expect[t][0] : '0, tag_expect[t].size()));
        end
        if (hit_full && t == hit_tag) begin
          hit_full = 0;
        end else if (held_tag[t]) begin
          held_tag[t] = 0;
          held_count--;
        end else if (v_state[0] == ST_HOLD && v_tag[0] == t) begin
          v_state[0] = ST_IDLE;
          exp_overrun_valid = v_late[0];
          exp_overrun_domain = tag_req[t].dom;
        end else if (v_state[1] == ST_HOLD && v_tag[1] == t) begin
          v_state[1] = ST_IDLE;
          exp_overrun_valid = v_late[1];
          exp_overrun_domain = tag_req[t].dom;
        end else begin
          fail($sformatf("tag %0d answered before its l2 response", t));
        end
        drain_mark[t] = 0;
        drain_unsure[t] = 0;
        answer_cycle_of[int'(tag_req[t].id)] = cycle;
        answer_of[int'(tag_req[t].id)] = p_rsp;
        tag_live[t] = 0;
        tag_expect[t].delete();
      end
    end

    // acceptance: look up the reference before this cycle's fills and flushes
    if (p_req_valid && p_req_ready) begin
      int t;
      t = int'(p_req.tag);
      if (tag_live[t]) fail($sformatf("tag %0d reused while outstanding", t));
      tag_live[t] = 1;
      tag_req[t] = p_req;
      tag_accept[t] = cycle;
      tag_expect[t].delete();
      accept_cycle_of[int'(p_req.id)] = cycle;
      if (cycle == last_reset_end + 1) cov_first_after_reset++;
      pend_valid = 1;
      pend_tag = t;
      pend_cycle = cycle;
      pend_fence = fence_now;
      pend_fence_word = p_fence;
      pend_slot = p_slot;
      paced_domain_at_accept = paced_domain(p_req.dom);
      release_at_accept = cycle + deadline_of(p_req.dom);
      pend_class = class_of(p_req);
      cov_class[pend_class]++;
      if (pend_class == CL_ADDRESS) begin
        cov_address[(kind_of(p_req) == `GCR_KIND_G ? 3 : 0)
                    + int'(kind_of(p_req) == `GCR_KIND_G ? p_req.gmode : p_req.s1mode) - 8]++;
      end
      if (pend_class == CL_BARE) begin
        cov_bare[p_req.priv == `GCR_PRIV_M ? 0 : (p_req.virt ? 2 : 1)]++;
      end
      pend_entries.delete();
      if (pend_class == CL_LOOKUP) nru_touch_next = nru_find(p_req.dom, p_req.va[58:12]);
      if (pend_class == CL_LOOKUP) begin
        foreach (cache[i]) begin
          if (entry_matches(cache[i], p_req)) pend_entries.push_back(cache[i]);
          else if (cache[i].gmxr && !p_req.gmxr) begin
            entry_t plain;
            plain = cache[i];
            plain.gmxr = 0;
            if (entry_matches(plain, p_req) && !cache[i].maybe) cov_gmxr_kept_apart++;
          end
        end
      end else begin
        tag_expect[t].push_back(immediate_result(p_req, pend_class));
      end
    end

    // grants
    for (int m = 0; m < 2; m++) begin
      if (p_l2req_valid[m] && p_l2req_ready[m] && v_state[m] == ST_SEND) begin
        v_state[m] = ST_FLIGHT;
        v_fence[m] = fence_now && fence_reaches(tag_req[v_tag[m]], p_fence);
        if (v_fence[m]) v_mark_after[m] = tb_epoch + 1;
        seen_req = p_l2req[m*L2REQ_W+:L2REQ_W];
        seen_access = seen_req[`GCR_L2REQ_PACC];
        sent_flags_of[int'(tag_req[v_tag[m]].id)] = {seen_req[`GCR_L2REQ_FORCED], seen_access[`GCR_PACC_DETACH]};
        if (grants_of.exists(int'(tag_req[v_tag[m]].id))) grants_of[int'(tag_req[v_tag[m]].id)]++;
        else grants_of[int'(tag_req[v_tag[m]].id)] = 1;
        v_wake[m] = wake_hits(m, p_wake_valid, p_wake_domain);
        rsp_pending[m] = 1;
        rsp_due[m] = cycle + knob_delay_min + rnd(knob_delay_max - knob_delay_min + 1);
        rsp_payload[m] = l2_answer(m);
        if (rsp_payload[m][`GCR_L2RSP_RETRY] && chance(knob_inflight_wake)) begin
          wake_t w;
          w.cycle = cycle + 1 + rnd(rsp_due[m] - cycle);
          w.bank = int'(tag_req[v_tag[m]].bank);
          w.dom = tag_req[v_tag[m]].dom;
          wake_q.push_back(w);
        end
      end
    end

    // wake-ups
    for (int m = 0; m < 2; m++) begin
      if (wake_hits(m, p_wake_valid, p_wake_domain)) begin
        if (v_state[m] == ST_FLIGHT) v_wake[m] = 1;
        if (v_state[m] == ST_WAIT) begin
          v_state[m] = ST_SEND;
          v_send_detach[m] = v_detach[m];
        end
      end
    end

    // l2 response
    if (action >= 0) begin
      int m;
      req_t r;
      m = m_rsp_target;
      r = tag_req[v_tag[m]];
      rsp_pending[m] = 0;
      if (stale_offset_probe > -100) begin
        int offset;
        offset = cycle - stale_offset_probe;
        if (offset >= -3 && offset <= 3) cov_stale_offset[offset+3]++;
      end
      case (action)
        1: begin
          if (p_l2rsp[`GCR_L2RSP_RETRY]) cov_retry_latched++;
          else v_discards[m]++;
          v_state[m] = ST_SEND;
          v_send_detach[m] = v_detach[m];
        end
        2: begin
          v_state[m] = ST_WAIT;
          cov_retry_waited++;
          if (!knob_no_auto_wake) begin
            wake_t w;
            w.cycle = cycle + 1 + rnd(20);
            w.bank = int'(r.bank);
            w.dom = r.dom;
            wake_q.push_back(w);
          end
        end
        3: begin
          xres_t x;
          x = xres_t'(p_l2rsp[`GCR_L2RSP_XRES]);
          v_state[m] = ST_SEND;
          // an abandoned update ends the discard hold of its request
          if (x.uretry) v_discards[m] = 0;
          cov_rsp_reason[resend_reason(r, x, p_l2rsp[`GCR_L2RSP_WALK], private_of(r, sent_forced(m), v_paced[m]))]++;
          v_forced[m] = 1;
          v_send_detach[m] = v_detach[m];
          cov_forced_l2++;
        end
        default: begin
          xres_t x;
          bit needs_gpa;
          logic [XRSP_W-1:0] value;
          x = xres_t'(p_l2rsp[`GCR_L2RSP_XRES]);
          value = translated_result(r, x, needs_gpa);
          tag_expect[v_tag[m]].push_back(value);
          tag_translation[v_tag[m]].delete();
          tag_translation[v_tag[m]].push_back(held_entry(r, x, value[`GCR_XRSP_FAULT]));
          cover_result(r, x, value, 1);
          cover_final(r, x, value, p_l2rsp[`GCR_L2RSP_WALK] && private_of(r, sent_forced(m), v_paced[m]));
          if (v_paced[m] && p_l2rsp[`GCR_L2RSP_WALK]) begin
            v_state[m] = ST_HOLD;
            v_held_word[m] = value;
            v_shown[m] = 0;
            drain_mark[v_tag[m]] = 0;
            drain_unsure[v_tag[m]] = 0;
          end else begin
            if (v_paced[m]) cov_ct_l2_hit++;
            held_tag[v_tag[m]] = 1;
            drain_mark[v_tag[m]] = 0;
            drain_unsure[v_tag[m]] = 0;
            held_count++;
            v_state[m] = ST_IDLE;
          end
          if (value[`GCR_XRSP_FAULT] && (value[`GCR_XRSP_GPA] >> 50) != 0) cov_gpa_high++;
          if (p_l2rsp[`GCR_L2RSP_WALK] && value[`GCR_XRSP_FAULT]) begin
            exp_fault_valid = 1;
            exp_fault_rec = '0;
            exp_fault_rec[`GCR_FREC_CORE] = 4'(CORE);
            exp_fault_rec[`GCR_FREC_DOM] = r.dom;
            exp_fault_rec[`GCR_FREC_CAUSE] = value[`GCR_XRSP_CAUSE];
            exp_fault_rec[`GCR_FREC_IMPL] = value[`GCR_XRSP_IMPL];
            exp_fault_rec[`GCR_FREC_VA] = r.va;
            exp_fault_rec[`GCR_FREC_GPA] = value[`GCR_XRSP_GPA];
            cov_fault_record++;
          end
          if (x.status == `GCR_ST_AF && x.s1valid && first_checked(r) && !first_stage_allows(r, x.s1perm)) begin
            cov_s1_before_bus_error++;
          end
          if (x.status == `GCR_ST_OK && !value[`GCR_XRSP_FAULT] && v_detach[m]) cov_detach_unfilled++;
          if (x.status == `GCR_ST_OK && !value[`GCR_XRSP_FAULT] && p_l2rsp[`GCR_L2RSP_DETACH]) begin
            cov_rsp_detach_unfilled++;
          end
          if (x.status == `GCR_ST_OK && !value[`GCR_XRSP_FAULT] && !v_detach[m]
              && !p_l2rsp[`GCR_L2RSP_DETACH]) begin
            reference_fill(r, x, cycle, flushed_now, p_quota[int'(r.dom)*`GCR_QUOTA_W+:`GCR_QUOTA_W]);
            nru_fill = 1;
            nru_fill_dom = r.dom;
            nru_fill_vpn = r.va[58:12];
          end
        end
      endcase
      v_wake[m] = 0;
    end

    // fence and domain flush
    if (fence_now) begin
      for (int i = cache.size() - 1; i >= 0; i--) begin
        if (cache[i].g) begin
          entry_t private_copy;
          private_copy = cache[i];
          private_copy.g = 0;
          if (fence_removes(cache[i], p_fence)) cov_global_removed++;
          else if (fence_removes(private_copy, p_fence)) cov_global_kept++;
        end
        if (fence_removes(cache[i], p_fence)) begin
          if (p_fence[`GCR_FENCE_AV] && p_fence[`GCR_FENCE_VPN] != cache[i].vpn
              && covers(cache[i].vpn, `GCR_SIZE_64K, p_fence[`GCR_FENCE_VPN])
              && (cache[i].size == `GCR_SIZE_64K || cache[i].s1size == `GCR_SIZE_64K)
              && !(cache[i].kind == `GCR_KIND_VS && p_fence[`GCR_FENCE_TYPE] >= `GCR_FENCE_GVMA)) begin
            cov_napot_fence_other++;
          end
          mru[cache[i].dom] = -1;
          cache.delete(i);
        end else if (p_fence[`GCR_FENCE_TYPE] == `GCR_FENCE_VVMA && p_fence[`GCR_FENCE_AV]
                     && cache[i].kind == `GCR_KIND_VS && cache[i].s1size == `GCR_SIZE_4K
                     && covers(cache[i].vpn, `GCR_SIZE_64K, p_fence[`GCR_FENCE_VPN])) begin
          // kept only by its address: the same fence at its own page removes it
          logic [`GCR_FENCE_W-1:0] own_page;
          own_page = p_fence;
          own_page[`GCR_FENCE_VPN] = cache[i].vpn;
          if (fence_removes(cache[i], own_page)) cov_napot_s1_own_page++;
        end
      end
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_FLIGHT && fence_reaches(tag_req[v_tag[m]], p_fence)) begin
          v_fence[m] = 1;
          v_mark_after[m] = tb_epoch + 1;
        end
        // a held release is fetched again only before its release cycle
        if (v_state[m] == ST_HOLD && cycle < v_release[m] && fence_reaches(tag_req[v_tag[m]], p_fence)) begin
          v_state[m] = ST_SEND;
          v_send_detach[m] = v_detach[m];
          v_fence[m] = 0;
          v_discards[m]++;
          tag_expect[v_tag[m]].delete();
          cov_ct_refetch++;
        end
      end
      if (hit_full) judge_held(hit_tag, p_fence, p_slot);
      for (int t = 0; t < 256; t++) if (held_tag[t]) judge_held(t, p_fence, p_slot);
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_HOLD && cycle >= v_release[m]) judge_held(v_tag[m], p_fence, p_slot);
      end
      cov_fence[p_fence[`GCR_FENCE_TYPE]][{p_fence[`GCR_FENCE_AV], p_fence[`GCR_FENCE_ASV] | p_fence[`GCR_FENCE_VMV],
                                           p_fence[`GCR_FENCE_DONLY]}]++;
      world_epoch++;
    end
    // the mark model's pages are kind s, so only an address sfence of every asid reaches them
    if (nru_on && fence_now) begin
      for (int i = 0; i < L1_ENTRIES; i++) begin
        if (p_fence[`GCR_FENCE_TYPE] != `GCR_FENCE_SFENCE || p_fence[`GCR_FENCE_ASV] || p_fence[`GCR_FENCE_DONLY]
            || !p_fence[`GCR_FENCE_AV]) begin
          fail("mark model given a fence it does not follow");
        end else if (nru_vpn[i] == p_fence[`GCR_FENCE_VPN]) begin
          nru_valid[i] = 0;
        end
      end
    end
    if (p_flush_valid) begin
      for (int i = cache.size() - 1; i >= 0; i--) begin
        if (p_flush[cache[i].dom]) begin
          mru[cache[i].dom] = -1;
          cache.delete(i);
        end
      end
      cov_domain_flush++;
    end

    // a held release stops holding in its release cycle, taken or not
    for (int m = 0; m < 2; m++) begin
      if (v_state[m] == ST_HOLD && cycle == v_release[m] && v_discards[m] >= 2) cov_hold_end[v_shown[m]]++;
    end
    exp_hold = 0;
    for (int m = 0; m < 2; m++) begin
      if (v_state[m] != ST_IDLE && v_discards[m] >= 2
          && !(v_state[m] == ST_HOLD && v_release[m] <= cycle + 1)) begin
        exp_hold = 1;
      end
    end

    if (nru_on) nru_step();
    nru_touch = nru_touch_next;

    // age watchdog
    if (cycle % 64 == 0) begin
      for (int t = 0; t < 256; t++) begin
        if (tag_live[t] && cycle - tag_accept[t] > TAG_AGE_LIMIT) begin
          $fatal(1, "tag %0d unanswered for %0d cycles", t, cycle - tag_accept[t]);
        end
      end
    end
  endtask

  // random request generation
  typedef struct {
    logic        virt;
    logic [3:0]  s1mode;
    logic [3:0]  gmode;
    logic [3:0]  dom;
    logic [15:0] asid;
    logic [13:0] vmid;
  } context_t;

  context_t contexts[$];
  logic [46:0] vpn_pool[$];

  function automatic logic [63:0] make_va(context_t c, logic [46:0] vpn, logic [11:0] offset);
    logic [63:0] va;
    va = {5'b0, vpn, offset};
    if (c.virt && c.s1mode == 0) return va;
    if (c.s1mode == `GCR_MODE_SV57) return {{7{va[56]}}, va[56:0]};
    if (c.s1mode == `GCR_MODE_SV48) return {{16{va[47]}}, va[47:0]};
    return {{25{va[38]}}, va[38:0]};
  endfunction

  function automatic req_t blank_req();
    req_t r;
    r = '0;
    r.id = 32'(next_id++);
    r.bank = 2'(rnd(4));
    r.set = 9'(rnd(512));
    r.keygen = 2'(rnd(4));
    r.s1ppn = 44'(rnd64());
    r.gppn = 44'(rnd64());
    return r;
  endfunction

  function automatic req_t make_req(context_t c, logic [46:0] vpn, logic [1:0] acc, logic [1:0] priv);
    req_t r;
    r = blank_req();
    r.virt = c.virt;
    r.s1mode = c.s1mode;
    r.gmode = c.gmode;
    r.dom = c.dom;
    r.asid = c.asid;
    r.vmid = c.vmid;
    r.acc = acc;
    r.priv = priv;
    r.va = make_va(c, vpn, 12'(rnd(4096)));
    return r;
  endfunction

  function automatic context_t random_context();
    context_t c;
    int k;
    k = rnd(10);
    c.virt = k >= 4;
    c.s1mode = (k >= 8) ? 4'd0 : 4'(8 + rnd(3));
    c.gmode = c.virt ? (chance(15) && k < 8 ? 4'd0 : 4'(8 + rnd(3))) : 4'(rnd(11));
    c.dom = 4'(rnd(NDOMAINS));
    c.asid = 16'(1 + rnd(3));
    c.vmid = 14'(7 + 2 * rnd(2));
    return c;
  endfunction

  function automatic void build_pool();
    logic [46:0] base;
    contexts.delete();
    vpn_pool.delete();
    for (int i = 0; i < 6; i++) contexts.push_back(random_context());
    for (int region = 0; region < 6; region++) begin
      base = {20'b0, 1'b0, 26'(rnd64())};
      if (region == 4) base = {2'b00, 19'h7ffff, 26'(rnd64())};
      // a page above the sv48 range, for sv57 and sv57x4
      if (region == 5) base = {3'(rnd(8)), 18'(rnd64()), 26'(rnd64())};
      for (int k = 0; k < 7; k++) begin
        vpn_pool.push_back(base ^ 47'(rnd(k < 4 ? 512 : 262144)));
      end
    end
  endfunction

  function automatic req_t random_request();
    req_t r;
    context_t c;
    int pick;
    // a few hot pages and contexts keep the hit rate up
    c = contexts[chance(60) ? rnd(2) : rnd(contexts.size())];
    r = make_req(c, vpn_pool[chance(60) ? rnd(10) : rnd(vpn_pool.size())], 2'(rnd(4)),
                 chance(50) ? `GCR_PRIV_U : `GCR_PRIV_S);
    r.sum = chance(50);
    r.mxr = chance(50);
    r.gmxr = chance(50);
    r.adue = chance(knob_enables);
    r.gadue = chance(knob_enables);
    pick = rnd(100);
    if (pick < 3) r.priv = `GCR_PRIV_M;
    else if (pick < 4) r.priv = 2'd2;
    else if (pick < 6) r.va = 64'(rnd64());
    else if (pick < 7) r.dom = 4'(rnd(16));
    else if (pick < 8) r.s1mode = 4'(rnd(16));
    else if (pick < 9) r.gmode = 4'(rnd(16));
    return r;
  endfunction

  function automatic logic [`GCR_FENCE_W-1:0] random_fence();
    logic [`GCR_FENCE_W-1:0] f;
    context_t c;
    f = '0;
    c = contexts[rnd(contexts.size())];
    f[`GCR_FENCE_TYPE] = 2'(rnd(16) == 0 ? 3 : rnd(3));
    f[`GCR_FENCE_AV] = chance(50);
    f[`GCR_FENCE_VPN] = vpn_pool[rnd(vpn_pool.size())];
    f[`GCR_FENCE_ASV] = chance(50);
    f[`GCR_FENCE_ASID] = chance(80) ? c.asid : 16'(rnd(8));
    f[`GCR_FENCE_VMV] = chance(50);
    f[`GCR_FENCE_VMID] = chance(80) ? c.vmid : 14'(rnd(16));
    f[`GCR_FENCE_DOM] = chance(80) ? c.dom : 4'(rnd(16));
    f[`GCR_FENCE_DONLY] = chance(50);
    return f;
  endfunction

  // free tag for a new request
  function automatic int free_tag();
    int start;
    start = rnd(256);
    for (int i = 0; i < 256; i++) begin
      int t;
      t = (start + i) % 256;
      if (!tag_live[t] && !(req_driving && int'(req_current.tag) == t)) return t;
    end
    return -1;
  endfunction

  // drivers for the next cycle, written after the model step
  task automatic drive_next();
    int next;
    bit accepted;
    next = cycle + 1;

    // reset
    if (sched_reset_cycle == next) begin
      reset_countdown = sched_reset_length;
      sched_reset_cycle = -1;
      if (req_driving || m_l2req_valid != 0) cov_reset_traffic++;
    end
    if (reset_countdown > 0) begin
      rst <= 1'b1;
      reset_countdown--;
      if (reset_countdown == 0) last_reset_end = next;
    end else begin
      rst <= 1'b0;
    end

    // core request
    accepted = p_req_valid && p_req_ready && !p_rst;
    if (accepted) req_driving = 0;
    if (!req_driving) begin
      if (req_q.size() == 0 && knob_random_traffic && chance(knob_req_rate)) begin
        req_q.push_back(random_request());
      end
      if (req_q.size() > 0) begin
        int t;
        t = free_tag();
        if (t >= 0) begin
          req_current = req_q.pop_front();
          req_current.tag = 8'(t);
          req_driving = 1;
        end
      end
    end
    s_req_valid <= req_driving;
    s_req <= pack_req(req_current);
    s_req_bank <= req_current.bank;
    s_req_set <= req_current.set;
    s_req_keygen <= req_current.keygen;
    p_req <= req_current;

    // core response backpressure and the merge's choice
    begin
      bit ready;
      bit offer;
      ready = chance(knob_rsp_ready);
      // no draw at the default, so that the directed runs keep their random streams
      offer = prev_out_hold || knob_offer >= 100 || chance(knob_offer);
      if (plan_ready.exists(next)) begin
        ready = plan_ready[next];
        plan_ready.delete(next);
      end
      if (plan_offer.exists(next)) begin
        offer = plan_offer[next];
        plan_offer.delete(next);
      end
      m_rsp_ready <= ready;
      offer_drive <= offer;
    end

    // l2 grants
    for (int m = 0; m < 2; m++) m_l2req_ready[m] <= chance(knob_grant) || (sched_grant_cycle == next);

    // l2 responses, one per cycle
    begin
      int best;
      best = -1;
      if (!knob_l2_hold) begin
        for (int m = 0; m < 2; m++) begin
          if (rsp_pending[m] && v_state[m] == ST_FLIGHT && rsp_due[m] <= next) begin
            if (best < 0 || rsp_due[m] < rsp_due[best]) best = m;
          end
        end
      end
      // a walk response is stamped with an s1 cycle from 4 to 30 cycles back, and reads
      // the page tables as they were in that cycle
      if (best >= 0 && rsp_payload[best][`GCR_L2RSP_WALK] && !rsp_payload[best][`GCR_L2RSP_RETRY]) begin
        int s1;
        int lo;
        int hi;
        int unsigned saved;
        hi = next - 4;
        lo = next - 30;
        if (lo <= last_reset_end) lo = last_reset_end + 1;
        if (lo > hi) lo = hi;
        if (knob_s1_cycle >= 0) s1 = knob_s1_cycle;
        else if (chance(50)) s1 = hi;
        else s1 = lo + rnd(hi - lo + 1);
        saved = world_epoch;
        world_epoch = world_hist[s1%64];
        if (!rsp_payload[best][`GCR_XRES_URETRY]) begin
          rsp_payload[best][`GCR_L2RSP_XRES] = pack_xres(l2_view(best, world_lookup(tag_req[v_tag[best]]), 1'b1, 1'b0));
        end
        world_epoch = saved;
        rsp_payload[best][`GCR_L2RSP_EPOCH] = 6'(epoch_hist[s1%64]);
      end
      s_l2rsp_valid <= best >= 0 && reset_countdown == 0;
      s_l2rsp_mshr <= best > 0;
      s_l2rsp <= best >= 0 ? rsp_payload[best] : L2RSP_W'(rnd64());
      if (best >= 0 && reset_countdown > 0) rsp_pending[best] = 0;
    end

    // wake-ups, one per bank per cycle
    begin
      logic [`GCR_NBANKS-1:0] wake_valid;
      logic [`GCR_NBANKS*`GCR_DOM_W-1:0] wake_domain;
      wake_valid = '0;
      wake_domain = '0;
      for (int i = 0; i < wake_q.size(); i++) begin
        if (wake_q[i].cycle <= next && !wake_valid[wake_q[i].bank]) begin
          wake_valid[wake_q[i].bank] = 1'b1;
          wake_domain[wake_q[i].bank*4+:4] = wake_q[i].dom;
          wake_q.delete(i);
          i--;
        end
      end
      for (int b = 0; b < `GCR_NBANKS; b++) begin
        if (!wake_valid[b] && chance(knob_noise_wake)) begin
          wake_valid[b] = 1'b1;
          wake_domain[b*4+:4] = 4'(rnd(16));
        end
      end
      s_wake_valid <= wake_valid;
      s_wake_domain <= wake_domain;
    end

    // fences, domain flushes and quotas
    if (knob_random_events && sched_fence_cycle < next && rnd(1000) < knob_fence_rate) begin
      sched_fence_cycle = next;
      sched_fence = random_fence();
      sched_slot = rnd(SLOTS);
    end
    flush_fence_valid <= sched_fence_cycle == next;
    flush_fence <= (sched_fence_cycle == next) ? sched_fence : `GCR_FENCE_W'(rnd64());
    flush_slot <= (sched_fence_cycle == next) ? SLOTS'(1) << sched_slot : SLOTS'(rnd64());
    if (sched_fence_cycle == next) last_fence_cycle = next;
    if (knob_random_events && sched_flush_cycle < next && rnd(1000) < 3) begin
      sched_flush_cycle = next;
      sched_flush = NDOMAINS'(rnd64() & rnd64());
    end
    if (knob_random_events && rnd(1000) < 3) begin
      int d;
      logic [`GCR_QUOTA_W-1:0] q;
      d = rnd(NDOMAINS);
      q = 7'(chance(30) ? rnd(3) : rnd(L1_ENTRIES + 8));
      if (chance(20)) q = 7'(L1_ENTRIES);
      // lowering a quota comes with a flush of that domain, as the block does
      if (q < quota_value[d]) begin
        if (sched_flush_cycle != next) sched_flush = '0;
        sched_flush_cycle = next;
        sched_flush[d] = 1'b1;
      end
      quota_value[d] = q;
    end
    flush_domain_valid <= sched_flush_cycle == next;
    flush_domains <= (sched_flush_cycle == next) ? sched_flush : NDOMAINS'(rnd64());
    for (int d = 0; d < NDOMAINS; d++) quota[d*`GCR_QUOTA_W+:`GCR_QUOTA_W] <= quota_value[d];

    // constant-time policy, the other l1's pending releases and a blocked core port
    if (knob_random_events && knob_peer > 0 && rnd(1000) < 4) begin
      int d;
      d = rnd(NDOMAINS);
      ct_en_value[d] = chance(50);
      ct_dl_value[d] = random_deadline();
    end
    for (int d = 0; d < NDOMAINS; d++) begin
      ct_enable[d] <= ct_en_value[d];
      ct_deadline[d*`GCR_CT_DL_W+:`GCR_CT_DL_W] <= 16'(ct_dl_value[d]);
    end
    for (int k = 0; k < 2; k++) begin
      if (peer_release[k] >= 0 && next > peer_release[k] + 2) peer_release[k] = -1;
      if (peer_release[k] < 0 && chance(knob_peer)) peer_release[k] = next + 2 + rnd(60);
      ct_peer_pending[k] <= peer_release[k] >= 0;
      ct_peer_remain[k*`GCR_CT_DL_W+:`GCR_CT_DL_W] <=
          (peer_release[k] < 0) ? 16'(rnd(65536)) : 16'((peer_release[k] > next) ? peer_release[k] - next : 0);
    end
    // the other l1 cannot hold the port while this l1's offer stands
    begin
      bit blocked;
      blocked = chance(knob_blocked);
      if (plan_blocked.exists(next)) begin
        blocked = plan_blocked[next];
        plan_blocked.delete(next);
      end
      m_rsp_blocked <= blocked && !prev_out_hold;
    end
    if (knob_random_events && sched_reset_cycle < next && rnd(6000) == 0) begin
      sched_reset_cycle = next + 1;
      sched_reset_length = 1 + rnd(4);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    p_rst = rst;
    p_req_valid = s_req_valid;
    p_req_ready = s_req_ready;
    p_rsp_valid = m_rsp_valid;
    p_rsp_ready = m_rsp_ready;
    p_rsp_offered = m_rsp_offered;
    p_rsp = m_rsp;
    p_l2req_valid = m_l2req_valid;
    p_l2req_ready = m_l2req_ready;
    p_l2req = m_l2req;
    p_l2rsp_valid = s_l2rsp_valid;
    p_l2rsp_mshr = s_l2rsp_mshr;
    p_l2rsp = s_l2rsp;
    p_wake_valid = s_wake_valid;
    p_wake_domain = s_wake_domain;
    p_fence_valid = flush_fence_valid;
    p_fence = flush_fence;
    p_slot = flush_slot;
    p_flush_valid = flush_domain_valid;
    p_flush = flush_domains;
    p_quota = quota;
    p_ct_enable = ct_enable;
    p_ct_deadline = ct_deadline;
    p_blocked = m_rsp_blocked;
    p_release = m_rsp_release;
    p_peer_pending = ct_peer_pending;
    p_pending = ct_pending;
    p_remain = ct_remain;
    p_peer_remain = ct_peer_remain;
    p_drain = fence_drain;
    p_hold = fence_hold;
    p_fault_valid = fault_valid;
    p_fault_rec = fault_rec;
    p_overrun_valid = overrun_valid;
    p_overrun_domain = overrun_domain;
    epoch_hist[cycle%64] = tb_epoch;
    world_hist[cycle%64] = world_epoch;
    model_step();
    tb_epoch = p_rst ? 0 : tb_epoch + int'(p_fence_valid);
    prev_out_hold = !p_rst && p_rsp_valid && p_rsp_offered && !p_rsp_ready;
    // source of a response passed over: 0 the hit slot, 1 the return buffer
    prev_passed = -1;
    if (!p_rst && p_rsp_valid && !p_rsp_offered) begin
      if (held_tag[int'(p_rsp[`GCR_XRSP_TAG])]) prev_passed = 1;
      else if (hit_full && p_rsp[`GCR_XRSP_TAG] == 8'(hit_tag)) prev_passed = 0;
    end
    drive_next();
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: run exceeded %0d cycles", CYCLE_LIMIT);
  end

  // deadlines around the walk latency of the l2 model, a few of them degenerate
  function automatic int random_deadline();
    if (chance(3)) return rnd(2);
    return 6 + rnd(50);
  endfunction

  // directed sequences
  function automatic void set_knobs_quiet();
    knob_req_rate = 100;
    knob_rsp_ready = 100;
    knob_grant = 100;
    knob_retry = 0;
    knob_delay_min = 5;
    knob_delay_max = 5;
    knob_walk = 50;
    knob_rsp_detach = 0;
    knob_noise_wake = 0;
    knob_inflight_wake = 0;
    knob_l2_hold = 0;
    knob_retry_next = 0;
    knob_no_auto_wake = 0;
    knob_random_traffic = 0;
    knob_random_events = 0;
    knob_fault_all = 0;
    knob_peer = 0;
    knob_blocked = 0;
    knob_offer = 100;
    knob_enables = 0;
    knob_update = 0;
    knob_uretry = 0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    forever begin
      bit busy;
      @(negedge clk);
      busy = req_q.size() != 0 || req_driving || pend_valid || hit_full || held_count != 0;
      for (int t = 0; t < 256; t++) busy |= tag_live[t];
      for (int m = 0; m < 2; m++) busy |= v_state[m] != ST_IDLE;
      if (!busy) break;
      guard++;
      if (guard > 20000) $fatal(1, "wait_idle did not drain");
    end
  endtask

  task automatic reset_dut(int length);
    @(negedge clk);
    sched_reset_cycle = cycle + 1;
    sched_reset_length = length;
    wait_cycles(length + 2);
  endtask

  task automatic flush_all();
    @(negedge clk);
    sched_flush_cycle = cycle + 1;
    sched_flush = '1;
    wait_cycles(2);
  endtask

  task automatic issue(req_t r);
    req_q.push_back(r);
  endtask

  task automatic run_one(req_t r, output int result);
    int id;
    id = int'(r.id);
    issue(r);
    wait_idle();
    result = outcome.exists(id) ? outcome[id] : OUT_NONE;
  endtask

  task automatic fence_on_slot(logic [`GCR_FENCE_W-1:0] f, int slot);
    @(negedge clk);
    sched_fence_cycle = cycle + 1;
    sched_fence = f;
    sched_slot = slot;
    wait_cycles(2);
  endtask

  task automatic fence_now(logic [`GCR_FENCE_W-1:0] f);
    fence_on_slot(f, rnd(SLOTS));
  endtask

  function automatic xres_t ok_page(logic [2:0] size, logic [2:0] s1size, bit global_page);
    xres_t x;
    x = '0;
    x.status = `GCR_ST_OK;
    x.ppn = 44'(rnd64());
    x.size = size;
    x.s1size = s1size;
    x.s1perm = 7'b1101111;
    x.s1perm[`GCR_S1_U] = 1'b0;
    x.s1perm[`GCR_S1_G] = global_page;
    x.gperm = 6'b111111;
    x.gpage = 47'(rnd64());
    x.s1valid = 1'b1;
    return x;
  endfunction

  function automatic context_t context_of(logic [1:0] kind, logic [3:0] dom, logic [15:0] asid,
                                          logic [13:0] vmid);
    context_t c;
    c.virt = kind != `GCR_KIND_S;
    c.s1mode = (kind == `GCR_KIND_G) ? 4'd0 : 4'd9;
    c.gmode = (kind == `GCR_KIND_S) ? 4'd0 : 4'd9;
    c.dom = dom;
    c.asid = asid;
    c.vmid = vmid;
    return c;
  endfunction

  function automatic void set_quota_all(int value);
    for (int d = 0; d < NDOMAINS; d++) quota_value[d] = 7'(value);
  endfunction

  // hit in one cycle and back-to-back hits
  task automatic test_hits();
    context_t c;
    req_t r;
    int result;
    int first_id;
    $display("test: hit timing");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    for (int i = 0; i < 4; i++) begin
      world_override[page_key(make_req(c, 47'h100 + 47'(i), 0, 0))] = ok_page(0, 0, 0);
      r = make_req(c, 47'h100 + 47'(i), `GCR_ACC_LOAD, `GCR_PRIV_S);
      run_one(r, result);
      if (result != OUT_MISS) fail("first access to a page must miss");
    end
    first_id = next_id;
    for (int i = 0; i < 12; i++) issue(make_req(c, 47'h100 + 47'(i % 4), `GCR_ACC_LOAD, `GCR_PRIV_S));
    wait_idle();
    for (int id = first_id; id < first_id + 12; id++) begin
      if (outcome[id] != OUT_HIT) fail($sformatf("request %0d should hit", id));
      if (answer_cycle_of[id] != accept_cycle_of[id] + 1) fail("hit not answered in one cycle");
      if (id > first_id && accept_cycle_of[id] != accept_cycle_of[id-1] + 1) fail("hits not back to back");
    end
  endtask

  // hit under miss, two misses, third blocked, held responses
  task automatic test_misses();
    context_t c;
    int first_id;
    $display("test: misses and held responses");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 1 % NDOMAINS, 2, 0);
    world_override[page_key(make_req(c, 47'h200, 0, 0))] = ok_page(0, 0, 0);
    issue(make_req(c, 47'h200, `GCR_ACC_LOAD, `GCR_PRIV_S));
    wait_idle();
    knob_delay_min = 40;
    knob_delay_max = 40;
    first_id = next_id;
    issue(make_req(c, 47'h300, `GCR_ACC_LOAD, `GCR_PRIV_S));
    issue(make_req(c, 47'h200, `GCR_ACC_LOAD, `GCR_PRIV_S));
    issue(make_req(c, 47'h200, `GCR_ACC_FETCH, `GCR_PRIV_S));
    issue(make_req(c, 47'h301, `GCR_ACC_LOAD, `GCR_PRIV_S));
    issue(make_req(c, 47'h302, `GCR_ACC_LOAD, `GCR_PRIV_S));
    issue(make_req(c, 47'h200, `GCR_ACC_LOAD, `GCR_PRIV_S));
    wait_idle();
    if (outcome[first_id+1] != OUT_HIT) fail("hit under miss");
    if (answer_cycle_of[first_id+1] > answer_cycle_of[first_id]) fail("hit waited for the miss");
    if (accept_cycle_of[first_id+4] < answer_cycle_of[first_id] - 2) fail("third miss was not held back");
    // held responses: the core stops taking responses
    knob_delay_min = 3;
    knob_delay_max = 9;
    knob_rsp_ready = 0;
    for (int i = 0; i < 6; i++) issue(make_req(c, 47'h400 + 47'(i), `GCR_ACC_STORE, `GCR_PRIV_U));
    wait_cycles(80);
    if (held_count != 3 && !(held_count == 2 && hit_full)) fail($sformatf("held %0d responses", held_count));
    knob_rsp_ready = 30;
    wait_idle();
    knob_rsp_ready = 100;
  endtask

  // quota and replacement
  task automatic fill_pages(context_t c, logic [46:0] base, int count);
    int result;
    for (int i = 0; i < count; i++) begin
      req_t r;
      r = make_req(c, base + 47'(i), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      run_one(r, result);
    end
  endtask

  // probes never refill: every miss is answered with an access fault
  task automatic probe_pages(context_t c, logic [46:0] base, int count, output int hits,
                             output logic [63:0] hit_mask);
    int result;
    bit saved;
    saved = knob_fault_all;
    knob_fault_all = 1;
    hits = 0;
    hit_mask = '0;
    for (int i = 0; i < count; i++) begin
      req_t r;
      r = make_req(c, base + 47'(i), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override.delete(page_key(r));
      run_one(r, result);
      if (result == OUT_HIT) begin
        hits++;
        hit_mask[i] = 1'b1;
      end
    end
    knob_fault_all = saved;
  endtask

  task automatic test_quota();
    context_t a;
    context_t b;
    int hits;
    int result;
    logic [63:0] mask;
    int low;
    $display("test: quotas");
    set_knobs_quiet();

    // reset default quota: a full l1 of one domain, then one more
    reset_dut(3);
    set_quota_all(L1_ENTRIES);
    wait_cycles(2);
    a = context_of(`GCR_KIND_S, 0, 1, 0);
    b = context_of(`GCR_KIND_S, 1, 1, 0);
    fill_pages(a, 47'h1000, L1_ENTRIES + 1);
    probe_pages(a, 47'h1000, L1_ENTRIES + 1, hits, mask);
    if (hits != L1_ENTRIES) fail($sformatf("default quota: %0d of %0d pages kept", hits, L1_ENTRIES + 1));
    // a full l1 of another domain is never evicted for this one
    fill_pages(b, 47'h2000, 2);
    probe_pages(b, 47'h2000, 2, hits, mask);
    if (hits != 0) fail("a domain with no entries took a full l1");

    // low quota
    flush_all();
    low = (L1_ENTRIES >= 8) ? 3 : 1;
    quota_value[1] = 7'(low);
    wait_cycles(2);
    fill_pages(a, 47'h3000, 4);
    fill_pages(b, 47'h4000, low + 2);
    probe_pages(b, 47'h4000, low + 2, hits, mask);
    if (hits != low) fail($sformatf("low quota: %0d kept, quota %0d", hits, low));
    probe_pages(a, 47'h3000, 4, hits, mask);
    if (hits != 4) fail("another domain's entries were replaced");

    // quota zero while the domain still holds entries: nothing new is cached, nothing is replaced
    quota_value[1] = 0;
    wait_cycles(2);
    for (int i = 0; i < 2; i++) begin
      req_t r;
      r = make_req(b, 47'h4800, `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      run_one(r, result);
      if (result != OUT_MISS) fail("quota zero cached a page over its own entries");
    end
    probe_pages(b, 47'h4000, low + 2, hits, mask);
    if (hits != low) fail("quota zero replaced an entry");
    flush_all();
    for (int i = 0; i < 3; i++) begin
      req_t r;
      r = make_req(b, 47'h5000, `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      run_one(r, result);
      if (result != OUT_MISS) fail("quota zero cached a page");
    end
    set_quota_all(L1_ENTRIES);
    wait_cycles(2);
  endtask

  // replacement state of one domain is not moved by another domain's accesses
  task automatic replacement_run(bit with_other, output logic [63:0] mask);
    context_t a;
    context_t b;
    int half;
    int hits;
    logic [63:0] other_mask;
    int result;
    a = context_of(`GCR_KIND_S, 0, 1, 0);
    b = context_of(`GCR_KIND_VS, 1, 3, 9);
    half = L1_ENTRIES / 2;
    reset_dut(2);
    set_quota_all(half);
    wait_cycles(2);
    fill_pages(b, 47'h7000, half);
    for (int step = 0; step < 3 * half; step++) begin
      req_t r;
      int page;
      page = (step * 7 + step / 3) % (half + 4);
      r = make_req(a, 47'h6000 + 47'(page), `GCR_ACC_LOAD, `GCR_PRIV_S);
      if (!world_override.exists(page_key(r))) world_override[page_key(r)] = ok_page(0, 0, 0);
      run_one(r, result);
      if (with_other) begin
        for (int k = 0; k < 3; k++) begin
          req_t o;
          o = make_req(b, 47'h7000 + 47'((step + k * 5) % (half + 3)), `GCR_ACC_LOAD, `GCR_PRIV_S);
          if (!world_override.exists(page_key(o))) world_override[page_key(o)] = ok_page(0, 0, 0);
          run_one(o, result);
        end
      end
    end
    probe_pages(a, 47'h6000, half + 4, hits, mask);
    if (hits != half) fail($sformatf("replacement run kept %0d of quota %0d", hits, half));
    probe_pages(b, 47'h7000, half + 3, hits, other_mask);
    if (hits != half) fail("other domain lost entries");
  endtask

  // the entry used last is never the next victim, also when a fill lands the cycle after a hit
  task automatic test_recent_use();
    context_t c;
    int hits;
    int result;
    logic [63:0] mask;
    $display("test: recent use protects an entry");
    set_knobs_quiet();
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    for (int variant = 0; variant < 3; variant++) begin
      req_t r;
      int quota_now;
      int hit_page;
      quota_now = (variant == 2) ? 2 : 3;
      hit_page = (variant == 2) ? 1 : 0;
      reset_dut(2);
      set_quota_all(quota_now);
      wait_cycles(2);
      fill_pages(c, 47'h8000, quota_now);
      r = make_req(c, 47'h8010, `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_delay_min = 40;
      knob_delay_max = 40;
      issue(r);
      while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_FLIGHT) rsp_due[m] = cycle + (variant == 1 ? 8 : 2);
      end
      issue(make_req(c, 47'h8000 + 47'(hit_page), `GCR_ACC_LOAD, `GCR_PRIV_S));
      knob_delay_min = 5;
      knob_delay_max = 5;
      wait_idle();
      if (variant != 1 && accept_cycle_of[next_id-1] + 1 != rsp_due[0]
          && accept_cycle_of[next_id-1] + 1 != rsp_due[1]) begin
        fail("hit and fill not in consecutive cycles");
      end
      if (variant == 2) begin
        // the fill is newer than the hit, so the next fill must not take it
        r = make_req(c, 47'h8011, `GCR_ACC_LOAD, `GCR_PRIV_S);
        world_override[page_key(r)] = ok_page(0, 0, 0);
        run_one(r, result);
        probe_pages(c, 47'h8010, 2, hits, mask);
        if (mask[1:0] != 2'b11) fail($sformatf("newest fills lost after a same-cycle hit: %b", mask[1:0]));
      end else begin
        probe_pages(c, 47'h8000 + 47'(hit_page), 1, hits, mask);
        if (hits != 1) fail($sformatf("entry used last was replaced (variant %0d)", variant));
      end
    end
    set_quota_all(L1_ENTRIES);
    wait_cycles(2);
  endtask

  // A hit and a fill of one domain in the same cycle while two or more of its entries are
  // unmarked, for a fill into a free entry, over an own entry and over a duplicate (the
  // forced walk of a store to a clean entry), at several timings. A fill at quota first
  // closes the domain's round, so only its own entry stays marked. Every entry's mark is
  // compared with the mark model in every cycle. The last variants take the hit in the other
  // domain, whose round that hit closes.
  task automatic test_nru_same_cycle();
    context_t a;
    context_t b;
    int result;
    int quota_now;
    $display("test: replacement marks with a hit and a fill in one cycle");
    set_knobs_quiet();
    world_private.delete();
    a = context_of(`GCR_KIND_S, 0, 1, 0);
    b = context_of(`GCR_KIND_S, 1, 1, 0);
    quota_now = (L1_ENTRIES >= 12) ? 6 : 4;
    for (int variant = 0; variant < 54; variant++) begin
      int placement;
      int hit_page;
      int offset;
      bit other_hit;
      req_t r;
      placement = variant % 3;
      offset = 1 + (variant / 3) % 6;
      other_hit = variant >= 36;
      hit_page = 2 + (variant / 3) % (quota_now - 1);
      reset_dut(2);
      set_quota_all(quota_now);
      wait_cycles(2);
      nru_on = 1;
      fill_pages(b, 47'h8800, 2);
      fill_pages(a, 47'h8900, quota_now);
      r = make_req(a, 47'h8900 + 47'(quota_now), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
      run_one(r, result);
      fill_pages(b, 47'h8810, 1);
      if (variant >= 18 && !other_hit) begin
        run_one(make_req(a, 47'h8900 + 47'(hit_page == 2 ? 3 : 2), `GCR_ACC_LOAD, `GCR_PRIV_S), result);
      end
      if (placement == 0) begin
        logic [`GCR_FENCE_W-1:0] f;
        f = '0;
        f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;
        f[`GCR_FENCE_AV] = 1'b1;
        f[`GCR_FENCE_VPN] = 47'h8901;
        fence_now(f);
      end

      // the fill, then a hit timed to land around the cycle of the fill
      if (placement == 2) begin
        r = svadu_req(a, 47'h8900 + 47'(quota_now), `GCR_ACC_STORE, 1, 0);
        world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
      end else begin
        r = make_req(a, 47'h8a00 + 47'(variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
        world_override[page_key(r)] = ok_page(0, 0, 0);
      end
      knob_delay_min = 40;
      knob_delay_max = 40;
      issue(r);
      while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_FLIGHT) rsp_due[m] = cycle + offset;
      end
      if (other_hit) issue(make_req(b, 47'h8800, `GCR_ACC_LOAD, `GCR_PRIV_S));
      else issue(make_req(a, 47'h8900 + 47'(hit_page), `GCR_ACC_LOAD, `GCR_PRIV_S));
      knob_delay_min = 5;
      knob_delay_max = 5;
      wait_idle();

      // later fills at quota follow the marks
      for (int k = 0; k < 3; k++) begin
        fill_pages(a, 47'h8b00 + 47'(variant * 4 + k), 1);
        run_one(make_req(a, 47'h8900 + 47'(2 + (hit_page + k) % (quota_now - 1)), `GCR_ACC_LOAD, `GCR_PRIV_S),
                result);
      end
      nru_on = 0;
    end
    world_private.delete();
    set_quota_all(L1_ENTRIES);
    wait_cycles(2);
  endtask

  task automatic test_replacement();
    logic [63:0] alone;
    logic [63:0] shared;
    $display("test: replacement isolation");
    set_knobs_quiet();
    replacement_run(0, alone);
    replacement_run(1, shared);
    if (alone != shared) fail($sformatf("victims moved by another domain: %h vs %h", alone, shared));
    set_quota_all(L1_ENTRIES);
    wait_cycles(2);
  endtask

  // fence filter: fill a small set, fence, probe every page
  task automatic test_fence_filter(int rounds);
    context_t fill_context[$];
    logic [46:0] fill_vpn[$];
    logic [5:0] fill_sizes[$];
    $display("test: fence filter");
    set_knobs_quiet();
    set_quota_all(L1_ENTRIES);
    for (int round = 0; round < rounds; round++) begin
      int count;
      logic [`GCR_FENCE_W-1:0] f;
      int result;
      flush_all();
      fill_context.delete();
      fill_vpn.delete();
      fill_sizes.delete();
      count = (L1_ENTRIES < 12) ? L1_ENTRIES : 12;
      for (int i = 0; i < count; i++) begin
        context_t c;
        req_t r;
        xres_t x;
        logic [1:0] kind;
        logic [2:0] size;
        logic [2:0] s1size;
        kind = 2'(rnd(3));
        c = context_of(kind, 4'(rnd(2)), 16'(1 + rnd(2)), 14'(7 + 2 * rnd(2)));
        size = 3'(rnd(4));
        s1size = size;
        if (kind == `GCR_KIND_VS && chance(50)) begin
          size = 3'(rnd(2));
          s1size = 3'(2 + rnd(2));
        end
        r = make_req(c, {21'b0, 26'(rnd64())} & ~((47'd1 << size_shift(s1size)) - 1)
                        | 47'(rnd(1 << size_shift(size))), `GCR_ACC_LOAD, `GCR_PRIV_S);
        x = ok_page(size, s1size, kind != `GCR_KIND_G && chance(30));
        world_override[page_key(r)] = x;
        run_one(r, result);
        fill_context.push_back(c);
        fill_vpn.push_back(r.va[58:12]);
        fill_sizes.push_back({s1size, size});
      end
      begin
        int pick;
        logic [1:0] wanted;
        logic [2:0] region;
        f = random_fence();
        f[`GCR_FENCE_TYPE] = 2'(round % 3);
        f[`GCR_FENCE_AV] = round / 3 % 2;
        f[`GCR_FENCE_ASV] = round / 6 % 2;
        f[`GCR_FENCE_VMV] = round / 6 % 2;
        f[`GCR_FENCE_DONLY] = round / 12 % 2;
        // aim at an entry of the kind the fence type removes, a fractured one where possible
        wanted = (round % 3 == 0) ? `GCR_KIND_S : ((round % 3 == 1) ? `GCR_KIND_VS : `GCR_KIND_G);
        pick = rnd(count);
        for (int i = 0; i < count; i++) begin
          int k;
          k = (pick + i) % count;
          if (kind_of(make_req(fill_context[k], fill_vpn[k], 0, 0)) == wanted) begin
            pick = k;
            if (fill_sizes[k] != 0) break;
          end
        end
        // the fence page is the entry's own page, another page of its first-stage leaf, or elsewhere
        region = 3'(fill_sizes[pick] >> 3);
        case (rnd(3))
          0: f[`GCR_FENCE_VPN] = fill_vpn[pick];
          1: f[`GCR_FENCE_VPN] = fill_vpn[pick] ^ 47'(1 + rnd((1 << size_shift(region)) - 1));
          default: f[`GCR_FENCE_VPN] = fill_vpn[pick] ^ (47'd1 << (size_shift(region) + rnd(9)));
        endcase
        f[`GCR_FENCE_ASID] = chance(80) ? fill_context[pick].asid : 16'(3);
        f[`GCR_FENCE_VMID] = chance(80) ? fill_context[pick].vmid : 14'(3);
        f[`GCR_FENCE_DOM] = fill_context[pick].dom;
      end
      fence_now(f);
      knob_fault_all = 1;
      for (int i = 0; i < count; i++) begin
        req_t r;
        r = make_req(fill_context[i], fill_vpn[i], `GCR_ACC_LOAD, `GCR_PRIV_S);
        world_override.delete(page_key(r));
        run_one(r, result);
      end
      knob_fault_all = 0;
    end
  endtask

  task automatic test_domain_flush();
    int hits;
    logic [63:0] mask;
    logic [NDOMAINS-1:0] flagged;
    $display("test: domain flush");
    set_knobs_quiet();
    flush_all();
    for (int d = 0; d < NDOMAINS && d < 4; d++) begin
      fill_pages(context_of(`GCR_KIND_S, 4'(d), 1, 0), 47'h9000 + 47'(d * 16), 2);
    end
    flagged = '0;
    flagged[1] = 1'b1;
    @(negedge clk);
    sched_flush_cycle = cycle + 1;
    sched_flush = flagged;
    wait_cycles(2);
    for (int d = 0; d < NDOMAINS && d < 4; d++) begin
      probe_pages(context_of(`GCR_KIND_S, 4'(d), 1, 0), 47'h9000 + 47'(d * 16), 2, hits, mask);
      if (hits != ((d == 1) ? 0 : 2)) fail($sformatf("domain flush left domain %0d with %0d", d, hits));
    end
    // a fill of the flushed domain in the flush cycle itself, and one cycle either side
    for (int offset = -1; offset <= 1; offset++) begin
      req_t r;
      int result;
      r = make_req(context_of(`GCR_KIND_S, 1, 1, 0), 47'h9100 + 47'(offset + 1), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_delay_min = 20;
      knob_delay_max = 20;
      issue(r);
      while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
      sched_flush_cycle = cycle + 4;
      sched_flush = flagged;
      for (int m = 0; m < 2; m++) begin
        if (v_state[m] == ST_FLIGHT) rsp_due[m] = cycle + 4 + offset;
      end
      knob_delay_min = 5;
      knob_delay_max = 5;
      wait_idle();
      probe_pages(context_of(`GCR_KIND_S, 1, 1, 0), 47'h9100 + 47'(offset + 1), 1, hits, mask);
      if (hits != ((offset < 0) ? 0 : (offset == 0 ? 0 : 1))) begin
        fail($sformatf("fill at flush offset %0d left %0d entries", offset, hits));
      end
    end
  endtask

  // l2 response arriving around the flush cycle
  task automatic test_stale_sweep();
    context_t c;
    int result;
    $display("test: stale responses around a fence");
    set_knobs_quiet();
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    for (int offset = -3; offset <= 3; offset++) begin
      for (int hit_page = 0; hit_page < 2; hit_page++) begin
        req_t r;
        logic [`GCR_FENCE_W-1:0] f;
        flush_all();
        r = make_req(c, 47'ha000 + 47'(offset + 3), `GCR_ACC_LOAD, `GCR_PRIV_S);
        world_override[page_key(r)] = ok_page(0, 0, 0);
        knob_delay_min = 30;
        knob_delay_max = 30;
        issue(r);
        while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
        f = '0;
        f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;
        f[`GCR_FENCE_AV] = 1'b1;
        f[`GCR_FENCE_VPN] = hit_page ? r.va[58:12] : 47'h3ffffff;
        sched_fence_cycle = cycle + 5;
        sched_fence = f;
        stale_offset_probe = cycle + 5;
        for (int m = 0; m < 2; m++) begin
          if (v_state[m] == ST_FLIGHT) rsp_due[m] = cycle + 5 + offset;
        end
        knob_delay_min = 5;
        knob_delay_max = 5;
        wait_idle();
        stale_offset_probe = -100;
        issue(make_req(c, r.va[58:12], `GCR_ACC_LOAD, `GCR_PRIV_S));
        wait_idle();
      end
    end
    // grant in the flush cycle
    begin
      req_t r;
      r = make_req(c, 47'hb000, `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_grant = 0;
      issue(r);
      wait_cycles(6);
      sched_fence_cycle = cycle + 1;
      sched_fence = '0;
      knob_grant = 100;
      wait_idle();
    end
  endtask

  // A marked mshr keeps a walk response only when its fill entered s1 after the cycle of the
  // last mark. The response is due 8 to 10 cycles after the first mark and its s1 cycle is set
  // around each mark; a request answered without being sent again was accepted.
  task automatic fresh_one(req_t r, bit walk, int marks, int unrelated_after, int s1_offset,
                           bit expect_kept);
    int id;
    int first_mark;
    int last_mark;
    int due;
    logic [`GCR_FENCE_W-1:0] f;
    logic [`GCR_FENCE_W-1:0] other_domain;
    f = '0;
    f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;
    other_domain = f;
    other_domain[`GCR_FENCE_DONLY] = 1'b1;
    other_domain[`GCR_FENCE_DOM] = r.dom + 4'd1;
    id = int'(r.id);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    knob_walk = walk ? 100 : 0;
    knob_delay_min = 200;
    knob_delay_max = 200;
    issue(r);
    while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
    first_mark = cycle + 2;
    last_mark = first_mark;
    sched_fence_cycle = first_mark;
    sched_fence = f;
    wait_cycles(2);
    // a second mark three cycles later
    if (marks > 1) begin
      last_mark = first_mark + 3;
      sched_fence_cycle = last_mark;
      sched_fence = f;
    end
    // fences of another domain in every cycle, which mark nothing here
    for (int k = 0; k < unrelated_after; k++) begin
      @(negedge clk);
      if (cycle + 1 != last_mark) begin
        sched_fence_cycle = cycle + 1;
        sched_fence = other_domain;
      end
    end
    due = (unrelated_after > 0) ? cycle + 8 : last_mark + 8;
    for (int m = 0; m < 2; m++) if (v_state[m] == ST_FLIGHT) rsp_due[m] = due;
    knob_s1_cycle = (unrelated_after > 0) ? due - 4 : last_mark + s1_offset;
    while (cycle < due + 1) @(negedge clk);
    knob_s1_cycle = -1;
    knob_delay_min = 5;
    knob_delay_max = 5;
    wait_idle();
    if (!grants_of.exists(id) || grants_of[id] != (expect_kept ? 1 : 2)) begin
      fail($sformatf("marks %0d, fences of another domain %0d, walk %0b, s1 at %0d from the mark: sent %0d times, expected %0d",
                     marks, unrelated_after, walk, s1_offset, grants_of.exists(id) ? grants_of[id] : 0,
                     expect_kept ? 1 : 2));
    end
  endtask

  task automatic test_fresh_fill();
    context_t c;
    int latency;
    int id;
    req_t r;
    $display("test: fills after a fence at a marked mshr");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    // one mark, fill from two cycles before it to three after, walk or l2 hit
    for (int offset = -2; offset <= 3; offset++) begin
      for (int walk = 0; walk < 2; walk++) begin
        fresh_one(make_req(c, 47'hc000 + 47'((offset + 2) * 2 + walk), `GCR_ACC_LOAD, `GCR_PRIV_S),
                  walk[0], 1, 0, offset, walk == 1 && offset >= 1);
      end
    end
    // a second mark moves the limit to its own cycle
    fresh_one(make_req(c, 47'hc100, `GCR_ACC_LOAD, `GCR_PRIV_S), 1, 2, 0, -2, 0);
    fresh_one(make_req(c, 47'hc101, `GCR_ACC_LOAD, `GCR_PRIV_S), 1, 2, 0, 1, 1);
    // fences that mark nothing here leave the limit alone, over the epoch range and past it
    fresh_one(make_req(c, 47'hc200, `GCR_ACC_LOAD, `GCR_PRIV_S), 1, 1, 3, 0, 1);
    fresh_one(make_req(c, 47'hc201, `GCR_ACC_LOAD, `GCR_PRIV_S), 1, 1, 40, 0, 1);
    fresh_one(make_req(c, 47'hc202, `GCR_ACC_LOAD, `GCR_PRIV_S), 1, 1, 70, 0, 1);
    // a paced request keeps its release cycle when a fresh fill is kept after the mark
    ct_en_value[0] = 1;
    ct_dl_value[0] = 60;
    wait_cycles(2);
    r = make_req(c, 47'hc300, `GCR_ACC_LOAD, `GCR_PRIV_S);
    id = int'(r.id);
    fresh_one(r, 1, 1, 0, 1, 1);
    latency = answer_cycle_of.exists(id) ? answer_cycle_of[id] - accept_cycle_of[id] : -1;
    if (latency != 60) fail($sformatf("paced request with a fresh fill answered after %0d cycles", latency));
    r = make_req(c, 47'hc301, `GCR_ACC_LOAD, `GCR_PRIV_S);
    id = int'(r.id);
    fresh_one(r, 1, 1, 0, 0, 0);
    latency = answer_cycle_of.exists(id) ? answer_cycle_of[id] - accept_cycle_of[id] : -1;
    if (latency != 60) fail($sformatf("paced request re-sent after a fence answered after %0d cycles", latency));
    set_pacing_off();
    wait_cycles(2);
    knob_walk = 50;
  endtask

  // retry with the wake-up after, before and in the same cycle
  task automatic test_retry();
    context_t c;
    $display("test: retry and wake-up");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_VS, 0, 1, 7);
    for (int order = 0; order < 5; order++) begin
      req_t r;
      int m;
      r = make_req(c, 47'hc000 + 47'(order), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_retry_next = 1;
      knob_no_auto_wake = 1;
      knob_delay_min = 8;
      knob_delay_max = 8;
      if (order == 4) begin
        // the wake-up lands in the grant cycle itself
        wake_t w;
        knob_grant = 0;
        issue(r);
        while (v_state[0] != ST_SEND && v_state[1] != ST_SEND) @(negedge clk);
        wait_cycles(3);
        w.bank = int'(r.bank);
        w.dom = r.dom;
        w.cycle = cycle + 1;
        wake_q.push_back(w);
        knob_grant = 100;
      end else begin
        issue(r);
      end
      while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
      if (order == 4) begin
        m = (v_state[0] == ST_FLIGHT) ? 0 : 1;
        if (!v_wake[m]) fail("wake-up in the grant cycle not seen");
        wait_idle();
        continue;
      end
      m = (v_state[0] == ST_FLIGHT) ? 0 : 1;
      begin
        wake_t w;
        w.bank = int'(r.bank);
        w.dom = r.dom;
        case (order)
          0: w.cycle = rsp_due[m] + 6;
          1: w.cycle = cycle + 2;
          2: w.cycle = rsp_due[m];
          default: begin
            // wrong domain first, then the right one
            wake_t other;
            other.bank = int'(r.bank);
            other.dom = r.dom ^ 4'd1;
            other.cycle = cycle + 2;
            wake_q.push_back(other);
            other.bank = (int'(r.bank) + 1) % 4;
            other.dom = r.dom;
            other.cycle = rsp_due[m] + 2;
            wake_q.push_back(other);
            w.cycle = rsp_due[m] + 9;
          end
        endcase
        wake_q.push_back(w);
      end
      wait_idle();
      knob_no_auto_wake = 0;
    end

    // A request retried again after each wake-up of its domain, as for an MSHR that is woken
    // for an entry reserved for another MSHR, re-sends on every wake-up, waiting or in flight.
    begin
      req_t r;
      int m;
      int retries;
      r = make_req(c, 47'hc010, `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_no_auto_wake = 1;
      knob_delay_min = 8;
      knob_delay_max = 8;
      retries = cov_retry_latched + cov_retry_waited;
      knob_retry_next = 1;
      issue(r);
      for (int k = 0; k < 4; k++) begin
        wake_t w;
        while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
        m = (v_state[0] == ST_FLIGHT) ? 0 : 1;
        w.bank = int'(r.bank);
        w.dom = r.dom;
        w.cycle = (k % 2 == 0) ? rsp_due[m] + 5 : cycle + 2;
        wake_q.push_back(w);
        while (v_state[m] == ST_FLIGHT) @(negedge clk);
        // the next grant is answered with a retry again, except after the last wake-up
        if (k < 3) knob_retry_next = 1;
        while (v_state[m] == ST_WAIT) @(negedge clk);
      end
      wait_idle();
      if (cov_retry_latched + cov_retry_waited - retries != 4)
        fail("request not retried four times in a row");
      knob_no_auto_wake = 0;
    end
  endtask

  // g-stage failure: on an l2 hit response and on an l1 hit
  task automatic test_forced_walk();
    context_t c;
    req_t r;
    xres_t x;
    int result;
    $display("test: forced walks");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_VS, 0, 1, 7);
    // l2 hit with a g-stage store failure
    r = make_req(c, 47'hd000, `GCR_ACC_STORE, `GCR_PRIV_S);
    x = ok_page(0, 0, 0);
    x.gperm[`GCR_GS_W] = 1'b0;
    world_override[page_key(r)] = x;
    knob_walk = 0;
    run_one(r, result);
    // l1 hit with the same failure
    r = make_req(c, 47'hd001, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = x;
    run_one(r, result);
    r = make_req(c, 47'hd001, `GCR_ACC_STORE, `GCR_PRIV_S);
    run_one(r, result);
    if (result != OUT_FORCED) fail("store to a g-stage read-only page did not force a walk");
    // first-stage dirty bit clear: page fault from the l1 hit
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    r = make_req(c, 47'hd002, `GCR_ACC_LOAD, `GCR_PRIV_S);
    x = ok_page(0, 0, 0);
    x.s1perm[`GCR_S1_D] = 1'b0;
    world_override[page_key(r)] = x;
    run_one(r, result);
    r = make_req(c, 47'hd002, `GCR_ACC_STORE, `GCR_PRIV_S);
    run_one(r, result);
    if (result != OUT_HIT) fail("store to a clean page did not fault from the hit");
    // vs with a bare g stage: the g-stage bits are not checked, on a hit or on a response
    c = context_of(`GCR_KIND_VS, 0, 2, 7);
    c.gmode = 4'd0;
    r = make_req(c, 47'hd004, `GCR_ACC_STORE, `GCR_PRIV_S);
    x = ok_page(0, 0, 0);
    x.gperm = '0;
    world_override[page_key(r)] = x;
    run_one(r, result);
    run_one(r, result);
    if (result != OUT_HIT) fail("bare g stage checked on a hit");
    // kind g entry
    c = context_of(`GCR_KIND_G, 0, 1, 9);
    r = make_req(c, 47'hd003, `GCR_ACC_LOAD, `GCR_PRIV_U);
    x = ok_page(0, 0, 0);
    x.s1perm = '0;
    x.gperm[`GCR_GS_X] = 1'b0;
    world_override[page_key(r)] = x;
    run_one(r, result);
    r = make_req(c, 47'hd003, `GCR_ACC_FETCH, `GCR_PRIV_U);
    run_one(r, result);
    if (result != OUT_FORCED) fail("fetch from a g-stage no-execute page did not force a walk");
    knob_walk = 50;
  endtask

  // Release 1.2 decision table. Each case names the path of the request, how many times its
  // MSHR was granted and whether it faulted, all from the rules; the model checks the words.
  task automatic svadu_case(req_t r, int path, int sends, bit fault, string what);
    int id;
    int result;
    int granted;
    id = int'(r.id);
    run_one(r, result);
    granted = grants_of.exists(id) ? grants_of[id] : 0;
    if (result != path) fail($sformatf("%s: path %0d, expected %0d", what, result, path));
    if (granted != sends) fail($sformatf("%s: sent %0d times, expected %0d", what, granted, sends));
    if (!answer_of.exists(id)) fail($sformatf("%s: no answer", what));
    else if (answer_of[id][`GCR_XRSP_FAULT] != fault) fail($sformatf("%s: fault %0b, expected %0b", what,
                                                                   answer_of[id][`GCR_XRSP_FAULT], fault));
  endtask

  function automatic req_t svadu_req(context_t c, logic [46:0] vpn, logic [1:0] acc, bit adue, bit gadue);
    req_t r;
    r = make_req(c, vpn, acc, `GCR_PRIV_S);
    r.adue = adue;
    r.gadue = gadue;
    return r;
  endfunction

  function automatic xres_t page_with(logic [2:0] size, bit first_a, bit first_d, bit gstage_a, bit gstage_d);
    xres_t x;
    x = ok_page(size, size, 0);
    x.s1perm[`GCR_S1_A] = first_a;
    x.s1perm[`GCR_S1_D] = first_d;
    x.gperm[`GCR_GS_A] = gstage_a;
    x.gperm[`GCR_GS_D] = gstage_d;
    return x;
  endfunction

  // l1 hits: a store to a clean page, at each stage, with each enable
  task automatic test_svadu_hits();
    context_t s_ctx;
    context_t vs_ctx;
    req_t r;
    xres_t clean;
    $display("test: a/d decisions on l1 hits");
    set_knobs_quiet();
    flush_all();
    world_private.delete();
    s_ctx = context_of(`GCR_KIND_S, 0, 1, 0);
    vs_ctx = context_of(`GCR_KIND_VS, 4'(1 % NDOMAINS), 1, 7);

    // first stage: the fault of release 1.1 without adue, a forced walk with it, and the
    // updated entry replaces the clean one so that the next store hits
    r = svadu_req(s_ctx, 47'h9100, `GCR_ACC_LOAD, 0, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    svadu_case(r, OUT_MISS, 1, 0, "load of a clean page");
    svadu_case(svadu_req(s_ctx, 47'h9100, `GCR_ACC_STORE, 0, 0), OUT_HIT, 0, 1, "store to a clean hit, adue 0");
    svadu_case(svadu_req(s_ctx, 47'h9100, `GCR_ACC_STORE, 0, 1), OUT_HIT, 0, 1, "store to a clean hit, gadue only");
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(svadu_req(s_ctx, 47'h9100, `GCR_ACC_STORE, 1, 0), OUT_FORCED, 1, 0, "store to a clean hit, adue 1");
    svadu_case(svadu_req(s_ctx, 47'h9100, `GCR_ACC_STORE, 0, 0), OUT_HIT, 0, 0, "store after the update");

    // g stage: every g-stage failure on a hit is walked again; gadue decides what the
    // forced walk may set, and its result is final
    r = svadu_req(vs_ctx, 47'h9200, `GCR_ACC_LOAD, 0, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
    svadu_case(r, OUT_MISS, 1, 0, "load of a g-stage clean page");
    svadu_case(svadu_req(vs_ctx, 47'h9200, `GCR_ACC_STORE, 0, 0), OUT_FORCED, 1, 1, "g-stage clean hit, gadue 0");
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(svadu_req(vs_ctx, 47'h9200, `GCR_ACC_STORE, 0, 1), OUT_FORCED, 1, 0, "g-stage clean hit, gadue 1");
    svadu_case(svadu_req(vs_ctx, 47'h9200, `GCR_ACC_STORE, 0, 0), OUT_HIT, 0, 0, "store after the g-stage update");

    // the first stage decides first: a clean first-stage page without adue faults from the hit
    // even when the g stage could be updated
    r = svadu_req(vs_ctx, 47'h9300, `GCR_ACC_LOAD, 0, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 0);
    svadu_case(r, OUT_MISS, 1, 0, "load of a page clean at both stages");
    svadu_case(svadu_req(vs_ctx, 47'h9300, `GCR_ACC_STORE, 0, 1), OUT_HIT, 0, 1, "first stage ahead of the g stage");
    // with adue the forced walk sets the first stage only, so the g stage faults, finally
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
    svadu_case(svadu_req(vs_ctx, 47'h9300, `GCR_ACC_STORE, 1, 0), OUT_FORCED, 1, 1, "first stage set, g stage final");

    // a first-stage failure other than a or d is a fault with either enable
    r = svadu_req(s_ctx, 47'h9400, `GCR_ACC_LOAD, 0, 0);
    clean = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    clean.s1perm[`GCR_S1_W] = 1'b0;
    world_override[page_key(r)] = clean;
    svadu_case(r, OUT_MISS, 1, 0, "load of a read-only clean page");
    svadu_case(svadu_req(s_ctx, 47'h9400, `GCR_ACC_STORE, 1, 1), OUT_HIT, 0, 1, "store to a read-only page, adue 1");
    world_private.delete();
  endtask

  // A=0 is never cached: a fetch, load or HLVX of such a page misses every time
  task automatic test_svadu_unaccessed();
    $display("test: pages with a clear are not cached");
    set_knobs_quiet();
    flush_all();
    world_private.delete();
    for (int kind = 0; kind < 3; kind++) begin
      context_t c;
      c = context_of(2'(kind), 4'(2 % NDOMAINS), 1, 9);
      for (int acc = 0; acc < 4; acc++) begin
        req_t r;
        logic [46:0] vpn;
        if (acc == `GCR_ACC_STORE) continue;
        vpn = 47'h9500 + 47'(kind * 16 + acc);
        r = svadu_req(c, vpn, 2'(acc), 0, 0);
        world_override[page_key(r)] = page_with(`GCR_SIZE_4K, kind == `GCR_KIND_G, 1, kind == `GCR_KIND_S, 1);
        knob_walk = 100;
        svadu_case(r, OUT_MISS, 1, 1, "first access to a page with a clear");
        svadu_case(svadu_req(c, vpn, 2'(acc), 0, 0), OUT_MISS, 1, 1, "second access to a page with a clear");
        // the private walk cannot set it either: the answer is final and nothing is cached
        svadu_case(svadu_req(c, vpn, 2'(acc), 1, 1), OUT_MISS, 2, 1, "access with enables, update refused");
        svadu_case(svadu_req(c, vpn, 2'(acc), 0, 0), OUT_MISS, 1, 1, "access after the refused update");
        // once the walk sets a, the page is cached
        world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
        svadu_case(svadu_req(c, vpn, 2'(acc), 1, 1), OUT_MISS, 2, 0, "access with enables, a set");
        svadu_case(svadu_req(c, vpn, 2'(acc), 0, 0), OUT_HIT, 0, 0, "access after a was set");
      end
    end
    knob_walk = 50;
    world_private.delete();
  endtask

  // l2 responses: l2 hits, ordinary walks, the a-bit guest-page fault and update retries
  task automatic test_svadu_responses();
    context_t s_ctx;
    context_t vs_ctx;
    context_t g_ctx;
    req_t r;
    xres_t x;
    $display("test: a/d decisions on l2 responses");
    set_knobs_quiet();
    flush_all();
    world_private.delete();
    private_retries.delete();
    s_ctx = context_of(`GCR_KIND_S, 4'(3 % NDOMAINS), 1, 0);
    vs_ctx = context_of(`GCR_KIND_VS, 4'(3 % NDOMAINS), 2, 7);
    g_ctx = context_of(`GCR_KIND_G, 4'(3 % NDOMAINS), 1, 9);

    // an l2 hit that needs d at the first stage
    knob_walk = 0;
    r = svadu_req(s_ctx, 47'ha100, `GCR_ACC_STORE, 1, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(r, OUT_MISS, 2, 0, "l2 hit, first-stage d, adue 1");
    r = svadu_req(s_ctx, 47'ha101, `GCR_ACC_STORE, 0, 1);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    svadu_case(r, OUT_MISS, 1, 1, "l2 hit, first-stage d, adue 0");

    // an ordinary walk that stops at a g-stage leaf with a clear, kind g and kind vs
    knob_walk = 100;
    for (int k = 0; k < 2; k++) begin
      context_t c;
      c = (k == 0) ? g_ctx : vs_ctx;
      r = svadu_req(c, 47'ha200 + 47'(k), `GCR_ACC_LOAD, 0, 1);
      world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 0, 0);
      world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
      svadu_case(r, OUT_MISS, 2, 0, "walk, g-stage a, gadue 1");
      r = svadu_req(c, 47'ha210 + 47'(k), `GCR_ACC_LOAD, 1, 0);
      world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 0, 0);
      svadu_case(r, OUT_MISS, 1, 1, "walk, g-stage a, gadue 0");
      // a store whose private walk leaves d clear gets the guest-page fault, finally
      r = svadu_req(c, 47'ha220 + 47'(k), `GCR_ACC_STORE, 0, 1);
      world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
      world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
      svadu_case(r, OUT_MISS, 2, 1, "walk, g-stage d, private walk final");
    end

    // first-stage a clear at a walk, kind vs: the walk stopped at the vs leaf
    r = svadu_req(vs_ctx, 47'ha300, `GCR_ACC_FETCH, 1, 0);
    x = page_with(`GCR_SIZE_4K, 0, 1, 0, 0);
    world_override[page_key(r)] = x;
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(r, OUT_MISS, 2, 0, "walk, first-stage a, adue 1");
    r = svadu_req(vs_ctx, 47'ha301, `GCR_ACC_FETCH, 0, 1);
    world_override[page_key(r)] = x;
    svadu_case(r, OUT_MISS, 1, 1, "walk, first-stage a, adue 0");

    // the a-bit guest-page fault of an implicit read: gadue decides
    x = '0;
    x.status = `GCR_ST_GPF;
    x.impl = 1'b1;
    x.abit = 1'b1;
    x.gpage = 47'h1234567;
    x.ppn = 44'h358;
    r = svadu_req(vs_ctx, 47'ha400, `GCR_ACC_LOAD, 0, 1);
    world_override[page_key(r)] = x;
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(r, OUT_MISS, 2, 0, "a-bit guest-page fault, gadue 1");
    r = svadu_req(vs_ctx, 47'ha401, `GCR_ACC_LOAD, 1, 0);
    world_override[page_key(r)] = x;
    svadu_case(r, OUT_MISS, 1, 1, "a-bit guest-page fault, gadue 0");
    if (!answer_of[int'(r.id)][`GCR_XRSP_IMPL]) fail("a-bit guest-page fault lost its implicit flag");

    // the implicit write of a vs update: the fault carries both flags
    r = svadu_req(vs_ctx, 47'ha500, `GCR_ACC_STORE, 1, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    x = '0;
    x.status = `GCR_ST_GPF;
    x.impl = 1'b1;
    x.implw = 1'b1;
    x.gpage = 47'h2345678;
    x.ppn = 44'h7f8;
    world_private[page_key(r)] = x;
    svadu_case(r, OUT_MISS, 2, 1, "implicit write of a vs update");
    if (!answer_of[int'(r.id)][`GCR_XRSP_IMPLW]) fail("implicit-write flag not reported");

    // update retries: each one walks again, forced
    r = svadu_req(s_ctx, 47'ha600, `GCR_ACC_LOAD, 1, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 0, 0, 1, 1);
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    private_retries[page_key(r)] = 2;
    svadu_case(r, OUT_MISS, 4, 0, "two update retries");
    knob_walk = 50;
    world_private.delete();
    private_retries.delete();
  endtask

  // private-on-miss requests of a constant-time domain, and the finality of their walks
  task automatic test_svadu_private();
    context_t c;
    req_t r;
    int d;
    $display("test: private-on-miss requests");
    set_knobs_quiet();
    set_pacing_off();
    flush_all();
    world_private.delete();
    private_retries.delete();
    d = 4 % NDOMAINS;
    ct_en_value[d] = 1;
    ct_dl_value[d] = 40;
    wait_cycles(2);
    c = context_of(`GCR_KIND_VS, 4'(d), 1, 7);

    // the walk of a private request is final
    knob_walk = 100;
    r = svadu_req(c, 47'hb100, `GCR_ACC_LOAD, 1, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 0, 0, 1, 1);
    svadu_case(r, OUT_MISS, 1, 1, "private walk with a clear, final");
    r = svadu_req(c, 47'hb101, `GCR_ACC_STORE, 0, 1);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
    svadu_case(r, OUT_MISS, 1, 1, "private walk with g-stage d clear, final");
    r = svadu_req(c, 47'hb102, `GCR_ACC_STORE, 0, 1);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 0);
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(r, OUT_MISS, 1, 0, "private walk that set d");
    // an update retry of a private-on-miss walk is walked again, forced
    r = svadu_req(c, 47'hb103, `GCR_ACC_LOAD, 1, 1);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    private_retries[page_key(r)] = 1;
    svadu_case(r, OUT_MISS, 2, 0, "private-on-miss update retry");

    // an l2 hit of a private-on-miss request is not final
    knob_walk = 0;
    r = svadu_req(c, 47'hb200, `GCR_ACC_STORE, 1, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(r, OUT_MISS, 2, 0, "private-on-miss l2 hit needing d");

    // without enables the request is not private, and its walk faults as in release 1.1
    knob_walk = 100;
    r = svadu_req(c, 47'hb300, `GCR_ACC_LOAD, 0, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 0, 0, 1, 1);
    svadu_case(r, OUT_MISS, 1, 1, "paced request without enables");
    knob_walk = 50;
    set_pacing_off();
    world_private.delete();
    private_retries.delete();
    wait_cycles(2);
  endtask

  // the newest fill wins over a larger, an equal and a smaller entry
  task automatic test_newest_fill();
    context_t c;
    req_t r;
    logic [46:0] base;
    $display("test: newest fill wins");
    set_knobs_quiet();
    world_private.delete();
    c = context_of(`GCR_KIND_S, 4'(5 % NDOMAINS), 3, 0);
    base = 47'h7c00;

    // larger: a clean 2 MiB entry, then a store whose private walk returns a dirty 4 KiB page
    flush_all();
    r = svadu_req(c, base + 47'h5, `GCR_ACC_LOAD, 0, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_2M, 1, 0, 1, 1);
    svadu_case(r, OUT_MISS, 1, 0, "clean 2 MiB fill");
    svadu_case(svadu_req(c, base + 47'h9, `GCR_ACC_LOAD, 0, 0), OUT_HIT, 0, 0, "hit in the 2 MiB entry");
    r = svadu_req(c, base + 47'h9, `GCR_ACC_STORE, 1, 0);
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    svadu_case(r, OUT_FORCED, 1, 0, "store over a clean 2 MiB entry");
    svadu_case(svadu_req(c, base + 47'h9, `GCR_ACC_STORE, 0, 0), OUT_HIT, 0, 0, "store hits the dirty 4 KiB entry");
    napot_expect(c, base + 47'ha, 1, 0, "2 MiB entry cleared by a 4 KiB fill");

    // smaller: a clean 4 KiB entry, then a dirty 2 MiB page over it
    flush_all();
    r = svadu_req(c, base + 47'h5, `GCR_ACC_LOAD, 0, 0);
    world_override[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    svadu_case(r, OUT_MISS, 1, 0, "clean 4 KiB fill");
    r = svadu_req(c, base + 47'h5, `GCR_ACC_STORE, 1, 0);
    world_private[page_key(r)] = page_with(`GCR_SIZE_2M, 1, 1, 1, 1);
    svadu_case(r, OUT_FORCED, 1, 0, "store over a clean 4 KiB entry");
    napot_expect(c, base + 47'h40, 1, 1, "2 MiB entry after replacing a 4 KiB one");

    // equal: two misses of one page outstanding, answered with different frames
    flush_all();
    for (int k = 0; k < 2; k++) begin
      req_t first;
      req_t second;
      xres_t older;
      xres_t newer;
      first = svadu_req(c, base + 47'h100 + 47'(k), `GCR_ACC_LOAD, 0, 0);
      second = svadu_req(c, base + 47'h100 + 47'(k), `GCR_ACC_LOAD, 0, 0);
      older = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
      newer = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
      world_override[page_key(first)] = older;
      knob_walk = 100;
      knob_delay_min = 20;
      knob_delay_max = 20;
      issue(first);
      issue(second);
      while (v_state[0] != ST_FLIGHT || v_state[1] != ST_FLIGHT) @(negedge clk);
      // the second walk reads the page tables after the first answer has filled
      for (int m = 0; m < 2; m++) begin
        if (tag_req[v_tag[m]].id == second.id) rsp_due[m] = rsp_due[m] + 12;
      end
      while (!answer_of.exists(int'(first.id))) @(negedge clk);
      world_override[page_key(first)] = newer;
      wait_idle();
      knob_walk = 50;
      knob_delay_min = 5;
      knob_delay_max = 5;
      if (outcome[int'(second.id)] != OUT_MISS) fail("second miss of one page not sent");
      svadu_case(svadu_req(c, base + 47'h100 + 47'(k), `GCR_ACC_LOAD, 0, 0), OUT_HIT, 0, 0, "hit after two equal fills");
    end
    world_private.delete();
  endtask

  function automatic void set_pacing_off();
    for (int d = 0; d < NDOMAINS; d++) ct_en_value[d] = 0;
    knob_peer = 0;
    knob_blocked = 0;
  endfunction

  // one paced request, answered by a walk after delay cycles; returns the cycles to its answer
  task automatic paced_one(req_t r, int delay, bit walk, output int latency);
    int id;
    id = int'(r.id);
    knob_delay_min = delay;
    knob_delay_max = delay;
    knob_walk = walk ? 100 : 0;
    world_override[page_key(r)] = ok_page(0, 0, 0);
    issue(r);
    wait_idle();
    latency = answer_cycle_of.exists(id) ? answer_cycle_of[id] - accept_cycle_of[id] : -1;
  endtask

  // constant-time release at the port
  task automatic test_constant_time();
    context_t c;
    context_t other;
    req_t r;
    int latency;
    int first_id;
    $display("test: constant-time release");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    other = context_of(`GCR_KIND_VS, 1, 2, 7);
    ct_en_value[0] = 1;
    ct_dl_value[0] = 40;
    wait_cycles(2);

    // a walk that finishes in time lands on the deadline, whatever its own latency
    for (int delay = 3; delay <= 33; delay += 10) begin
      r = make_req(c, 47'he100 + 47'(delay), `GCR_ACC_LOAD, `GCR_PRIV_S);
      paced_one(r, delay, 1, latency);
      if (latency != 40) fail($sformatf("paced walk of delay %0d answered after %0d cycles", delay, latency));
    end
    // late walk, l2 hit, l1 hit, and a domain without pacing
    r = make_req(c, 47'he200, `GCR_ACC_LOAD, `GCR_PRIV_S);
    paced_one(r, 45, 1, latency);
    if (latency <= 40) fail("late walk answered before it returned");
    r = make_req(c, 47'he201, `GCR_ACC_LOAD, `GCR_PRIV_S);
    paced_one(r, 5, 0, latency);
    if (latency >= 40) fail("l2 hit was paced");
    r = make_req(c, 47'he100 + 47'(3), `GCR_ACC_LOAD, `GCR_PRIV_S);
    paced_one(r, 5, 1, latency);
    if (latency != 1) fail("l1 hit was paced");
    r = make_req(other, 47'he202, `GCR_ACC_LOAD, `GCR_PRIV_S);
    paced_one(r, 5, 1, latency);
    if (latency >= 40) fail("a domain without pacing was paced");

    // back-to-back misses land one cycle apart or later, never together
    knob_delay_min = 4;
    knob_delay_max = 12;
    knob_walk = 100;
    first_id = next_id;
    for (int i = 0; i < 6; i++) begin
      r = make_req(c, 47'he300 + 47'(i), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      issue(r);
    end
    wait_idle();
    for (int id = first_id; id < first_id + 6; id++) begin
      if (answer_cycle_of[id] - accept_cycle_of[id] != 40) fail($sformatf("request %0d not on its deadline", id));
    end

    // the other l1 holds releases: the port waits rather than share a release cycle
    knob_peer = 60;
    first_id = next_id;
    for (int i = 0; i < 20; i++) begin
      r = make_req(c, 47'he400 + 47'(i), i % 3 == 0 ? `GCR_ACC_FETCH : `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      issue(r);
      if (i % 4 == 3) wait_idle();
    end
    wait_idle();
    knob_peer = 0;

    // a fence that reaches a response waiting for its release fetches it again, in time
    for (int variant = 0; variant < 3; variant++) begin
      logic [`GCR_FENCE_W-1:0] f;
      int id;
      r = make_req(c, 47'he500 + 47'(variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      id = int'(r.id);
      knob_delay_min = 5;
      knob_delay_max = 5;
      issue(r);
      while (v_state[0] != ST_HOLD && v_state[1] != ST_HOLD) @(negedge clk);
      f = '0;
      f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;
      f[`GCR_FENCE_AV] = 1'b1;
      f[`GCR_FENCE_VPN] = r.va[58:12];
      // the last variant is another address space: the held response stays
      f[`GCR_FENCE_ASV] = variant == 2;
      f[`GCR_FENCE_ASID] = 16'd9;
      // the second variant fences late, so the fetch again overruns
      if (variant == 1) wait_cycles(25);
      fence_now(f);
      wait_idle();
      latency = answer_cycle_of[id] - accept_cycle_of[id];
      if (variant != 1 && latency != 40) fail($sformatf("fenced release variant %0d after %0d cycles", variant, latency));
      if (variant == 1 && latency <= 40) fail("release fetched again after the deadline was not late");
    end

    // the core port blocked by the other l1 and a core that does not take the release
    knob_blocked = 100;
    r = make_req(c, 47'he600, `GCR_ACC_LOAD, `GCR_PRIV_S);
    paced_one(r, 5, 1, latency);
    knob_blocked = 0;
    knob_rsp_ready = 30;
    for (int i = 0; i < 8; i++) begin
      r = make_req(c, 47'he610 + 47'(i), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      issue(r);
    end
    wait_idle();
    knob_rsp_ready = 100;

    // degenerate deadlines
    for (int dl = 0; dl < 2; dl++) begin
      ct_dl_value[0] = dl;
      wait_cycles(2);
      r = make_req(c, 47'he700 + 47'(dl), `GCR_ACC_LOAD, `GCR_PRIV_S);
      paced_one(r, 3, 1, latency);
    end
    set_pacing_off();
    knob_walk = 50;
    wait_cycles(2);
  endtask

  // A release is not delayed by a response of its own l1 that the merge passed over in the
  // cycle before (offered low, ready low), from the hit slot or the return buffer. One that
  // the core port offered and the core refused stays ahead of it, and the release is late.
  task automatic test_release_after_pass();
    context_t c;
    context_t other;
    req_t paced;
    req_t early;
    int result;
    $display("test: release after a passed-over response");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 0, 5, 0);
    other = context_of(`GCR_KIND_VS, 1, 2, 7);
    ct_en_value[0] = 1;
    ct_dl_value[0] = 30;
    wait_cycles(2);

    for (int variant = 0; variant < 4; variant++) begin
      bit from_buffer;
      bit refused;
      int m;
      int release_cycle;
      int overruns_before;
      int latency;
      logic [7:0] paced_tag;
      logic [7:0] early_tag;
      string what;
      from_buffer = variant % 2 == 1;
      refused = variant >= 2;
      what = $sformatf("%s %s", from_buffer ? "held response" : "hit",
                       refused ? "refused" : "passed over");

      // the early response: an l1 hit, or a walk of a domain without pacing
      early = make_req(other, 47'h9100 + 47'(variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(early)] = ok_page(0, 0, 0);
      if (!from_buffer) begin
        run_one(early, result);
        early = make_req(other, 47'h9100 + 47'(variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      end

      knob_walk = 100;
      knob_delay_min = 4;
      knob_delay_max = 4;
      paced = make_req(c, 47'h9000 + 47'(variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(paced)] = ok_page(0, 0, 0);
      issue(paced);
      while (!((v_state[0] == ST_HOLD && v_paced[0]) || (v_state[1] == ST_HOLD && v_paced[1]))) begin
        @(negedge clk);
      end
      m = (v_state[0] == ST_HOLD && v_paced[0]) ? 0 : 1;
      release_cycle = v_release[m];
      paced_tag = 8'(v_tag[m]);
      if (release_cycle < cycle + 12) fail($sformatf("%s: release cycle too close to set up", what));

      // the core takes nothing before the release cycle, and takes what it is offered then
      for (int k = cycle + 1; k < release_cycle; k++) begin
        plan_ready[k] = 1'b0;
        plan_offer[k] = refused;
      end
      plan_ready[release_cycle] = 1'b1;
      plan_offer[release_cycle] = 1'b1;
      overruns_before = cov_overruns;
      issue(early);

      while (cycle < release_cycle - 1) @(negedge clk);
      early_tag = m_rsp[`GCR_XRSP_TAG];
      if (!m_rsp_valid || early_tag == paced_tag || m_rsp_ready || m_rsp_offered != refused)
        fail($sformatf("%s: early response not waiting at the port the cycle before the release", what));
      if (from_buffer ? held_count != 1 : !hit_full)
        fail($sformatf("%s: early response not from its source", what));

      @(negedge clk);
      if (refused) begin
        if (!m_rsp_valid || m_rsp[`GCR_XRSP_TAG] != early_tag || m_rsp_release)
          fail($sformatf("%s: refused response not kept ahead of the release", what));
      end else begin
        if (!m_rsp_valid || m_rsp[`GCR_XRSP_TAG] != paced_tag || !m_rsp_release || !m_rsp_offered)
          fail($sformatf("%s: release not offered in its release cycle", what));
      end

      wait_idle();
      wait_cycles(3);
      latency = answer_cycle_of[int'(paced.id)] - accept_cycle_of[int'(paced.id)];
      if (refused && (latency != 31 || cov_overruns != overruns_before + 1))
        fail($sformatf("%s: release after %0d cycles with %0d overruns, expected 31 and 1", what,
                       latency, cov_overruns - overruns_before));
      if (!refused && (latency != 30 || cov_overruns != overruns_before))
        fail($sformatf("%s: release after %0d cycles with %0d overruns, expected 30 and 0", what,
                       latency, cov_overruns - overruns_before));
    end
    set_pacing_off();
    knob_walk = 50;
    knob_delay_min = 5;
    knob_delay_max = 5;
    wait_cycles(2);
  endtask

  // Two paced releases of one l1 fall due in consecutive cycles, the first in mshr 0. When
  // the other l1 holds the port in the first release cycle, the first release is shown, not
  // offered and late, and the second still leaves in its own cycle. When the core refuses the
  // first release instead, it stays ahead and the second is late.
  task automatic test_release_behind_shown();
    context_t c;
    $display("test: release due behind one shown and not taken");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 0, 6, 0);
    ct_en_value[0] = 1;
    ct_dl_value[0] = 30;
    wait_cycles(2);

    for (int variant = 0; variant < 2; variant++) begin
      bit refused;
      req_t first;
      req_t second;
      int first_release;
      int overruns_before;
      int first_latency;
      int second_latency;
      logic [7:0] first_tag;
      logic [7:0] second_tag;
      string what;
      refused = variant == 1;
      what = refused ? "first release refused" : "port held by the other l1";

      knob_walk = 100;
      knob_delay_min = 4;
      knob_delay_max = 4;
      first = make_req(c, 47'h9200 + 47'(2 * variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      second = make_req(c, 47'h9201 + 47'(2 * variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(first)] = ok_page(0, 0, 0);
      world_override[page_key(second)] = ok_page(0, 0, 0);
      issue(first);
      issue(second);
      while (!(v_state[0] == ST_HOLD && v_paced[0] && v_state[1] == ST_HOLD && v_paced[1])) begin
        @(negedge clk);
      end
      first_release = v_release[0];
      first_tag = 8'(v_tag[0]);
      second_tag = 8'(v_tag[1]);
      if (v_release[1] != first_release + 1)
        fail($sformatf("%s: releases due at %0d and %0d, not in consecutive cycles", what,
                       first_release, v_release[1]));
      if (first_release < cycle + 4) fail($sformatf("%s: release cycle too close to set up", what));

      // the core takes nothing in the first release cycle, and everything from the next
      plan_ready[first_release] = 1'b0;
      plan_offer[first_release] = refused;
      plan_blocked[first_release] = !refused;
      plan_blocked[first_release + 1] = 1'b0;
      overruns_before = cov_overruns;

      while (cycle < first_release) @(negedge clk);
      if (!m_rsp_valid || m_rsp[`GCR_XRSP_TAG] != first_tag || m_rsp_offered != refused)
        fail($sformatf("%s: first release not at the port in its release cycle", what));

      @(negedge clk);
      if (refused) begin
        if (!m_rsp_valid || m_rsp[`GCR_XRSP_TAG] != first_tag || m_rsp_release)
          fail($sformatf("%s: refused release not kept ahead of the next", what));
      end else begin
        if (!m_rsp_valid || m_rsp[`GCR_XRSP_TAG] != second_tag || !m_rsp_release || !m_rsp_offered)
          fail($sformatf("%s: second release not offered in its release cycle", what));
      end

      wait_idle();
      wait_cycles(3);
      first_latency = answer_cycle_of[int'(first.id)] - accept_cycle_of[int'(first.id)];
      second_latency = answer_cycle_of[int'(second.id)] - accept_cycle_of[int'(second.id)];
      if (first_latency != (refused ? 31 : 32) || second_latency != (refused ? 31 : 30)
          || cov_overruns != overruns_before + 1)
        fail($sformatf("%s: releases after %0d and %0d cycles with %0d overruns, expected %0d, %0d and 1",
                       what, first_latency, second_latency, cov_overruns - overruns_before,
                       refused ? 31 : 32, refused ? 31 : 30));
    end
    set_pacing_off();
    knob_walk = 50;
    knob_delay_min = 5;
    knob_delay_max = 5;
    wait_cycles(2);
  endtask

  // fence drain and the discard hold
  task automatic test_fence_progress();
    context_t c;
    context_t other;
    req_t r;
    logic [`GCR_FENCE_W-1:0] f;
    int result;
    $display("test: fence drain and discard hold");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 0, 3, 0);
    other = context_of(`GCR_KIND_VS, 1, 2, 7);
    f = '0;
    f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;

    // a held hit and a held walk response keep the drain up until the core takes them
    r = make_req(c, 47'hf000, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    run_one(r, result);
    knob_rsp_ready = 0;
    issue(make_req(c, 47'hf000, `GCR_ACC_LOAD, `GCR_PRIV_S));
    r = make_req(c, 47'hf001, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    issue(r);
    wait_cycles(20);
    fence_on_slot(f, SLOTS - 1);
    wait_cycles(30);
    if (fence_drain != SLOTS'(1) << (SLOTS - 1)) fail("drain not the fence's slot with responses held");
    knob_rsp_ready = 100;
    wait_idle();
    wait_cycles(2);
    if (fence_drain != '0) fail("drain still high after the held responses left");

    // a paced release offered and not taken counts at a fence until the core takes it
    ct_en_value[0] = 1;
    ct_dl_value[0] = 20;
    wait_cycles(2);
    knob_walk = 100;
    r = make_req(c, 47'hf010, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    knob_rsp_ready = 0;
    issue(r);
    while (!((v_state[0] == ST_HOLD && v_shown[0]) || (v_state[1] == ST_HOLD && v_shown[1]))) begin
      @(negedge clk);
    end
    fence_on_slot(f, 1);
    wait_cycles(1);
    if (fence_drain != SLOTS'(2)) fail("drain not the fence's slot with a release offered");
    knob_rsp_ready = 100;
    wait_idle();

    // A due release that an earlier response keeps off the port counts at a fence and is not
    // fetched again. The earlier response is of kind VS, which the fence does not match.
    knob_rsp_ready = 0;
    r = make_req(other, 47'hf020, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    issue(r);
    r = make_req(c, 47'hf021, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    issue(r);
    while (!((v_state[0] == ST_HOLD && cycle > v_release[0]) || (v_state[1] == ST_HOLD && cycle > v_release[1]))) begin
      @(negedge clk);
    end
    if (v_shown[0] || v_shown[1]) fail("release offered past a response not taken");
    fence_on_slot(f, 2);
    wait_cycles(1);
    if (fence_drain != SLOTS'(4)) fail("drain not the fence's slot with a due release kept off the port");
    if (v_state[0] == ST_SEND || v_state[1] == ST_SEND) fail("due release fetched again");
    knob_rsp_ready = 100;
    wait_idle();

    // Two fences before its release cycle fetch a paced release again, so that its mshr holds
    // the fence ports. The hold ends in the release cycle although the core does not take
    // the release, offered in that cycle or kept off the port by an earlier response.
    ct_dl_value[0] = 60;
    wait_cycles(2);
    for (int variant = 0; variant < 2; variant++) begin
      int paced_at;
      knob_rsp_ready = 0;
      if (variant == 1) begin
        r = make_req(other, 47'hf030, `GCR_ACC_LOAD, `GCR_PRIV_S);
        world_override[page_key(r)] = ok_page(0, 0, 0);
        issue(r);
      end
      r = make_req(c, 47'hf031 + 47'(variant), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      issue(r);
      for (int k = 0; k < 2; k++) begin
        while (!((v_state[0] == ST_HOLD && v_paced[0]) || (v_state[1] == ST_HOLD && v_paced[1]))) begin
          @(negedge clk);
        end
        fence_now(f);
      end
      while (!((v_state[0] == ST_HOLD && v_paced[0]) || (v_state[1] == ST_HOLD && v_paced[1]))) begin
        @(negedge clk);
      end
      paced_at = (v_state[0] == ST_HOLD && v_paced[0]) ? v_release[0] : v_release[1];
      if (!fence_hold) fail("discard hold not raised by two fetches again");
      while (cycle < paced_at + 3) @(negedge clk);
      if (fence_hold) fail($sformatf("discard hold kept past the release cycle, variant %0d", variant));
      knob_rsp_ready = 100;
      wait_idle();
    end
    set_pacing_off();
    knob_walk = 50;
    wait_cycles(2);

    // fences that keep reaching a request in flight: the hold rises after two discards. The
    // answers are l2 hits, because a walk that entered its bank after a mark is kept.
    knob_delay_min = 12;
    knob_delay_max = 12;
    knob_walk = 0;
    r = make_req(c, 47'hf100, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    issue(r);
    for (int i = 0; i < 6; i++) begin
      wait_cycles(6);
      fence_now(f);
    end
    wait_idle();
    knob_walk = 50;
    if (cov_hold == 0) fail("discard hold never rose");
  endtask

  // One held response against a fence that it does not match and then one that it matches,
  // each on its own slot. A hit is held when its page was looked up before, a walk response
  // otherwise.
  task automatic drain_case(req_t r, xres_t x, bit hit, logic [`GCR_FENCE_W-1:0] other,
                            logic [`GCR_FENCE_W-1:0] same, string what);
    int result;
    int other_slot;
    int same_slot;
    other_slot = rnd(SLOTS);
    same_slot = (other_slot + 1 + rnd(SLOTS - 1)) % SLOTS;
    world_override[page_key(r)] = x;
    if (hit) run_one(r, result);
    knob_rsp_ready = 0;
    issue(r);
    wait_cycles(30);
    if (!m_rsp_valid) fail($sformatf("%s: response not held", what));
    fence_on_slot(other, other_slot);
    wait_cycles(3);
    if (fence_drain != '0) fail($sformatf("%s: drain %h for a fence it does not match", what, fence_drain));
    fence_on_slot(same, same_slot);
    wait_cycles(3);
    if (fence_drain != SLOTS'(1) << same_slot) begin
      fail($sformatf("%s: drain %h, expected slot %0d alone", what, fence_drain, same_slot));
    end
    knob_rsp_ready = 100;
    wait_idle();
    wait_cycles(2);
    if (fence_drain != '0) fail($sformatf("%s: drain %h after the response was taken", what, fence_drain));
  endtask

  task automatic test_drain_match();
    context_t c;
    req_t r;
    xres_t x;
    logic [`GCR_FENCE_W-1:0] base;
    logic [`GCR_FENCE_W-1:0] other;
    logic [`GCR_FENCE_W-1:0] same;
    $display("test: fence drain by matching held response and slot");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_S, 1, 5, 0);
    base = '0;
    base[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;

    for (int hit = 0; hit < 2; hit++) begin
      // another domain
      r = make_req(c, 47'h1a000 + 47'(hit * 16), `GCR_ACC_LOAD, `GCR_PRIV_S);
      other = base;
      other[`GCR_FENCE_DONLY] = 1'b1;
      other[`GCR_FENCE_DOM] = 4'd0;
      same = other;
      same[`GCR_FENCE_DOM] = 4'd1;
      drain_case(r, ok_page(`GCR_SIZE_4K, `GCR_SIZE_4K, 0), hit, other, same, "other domain");

      // another asid
      r = make_req(c, 47'h1a001 + 47'(hit * 16), `GCR_ACC_LOAD, `GCR_PRIV_S);
      other = base;
      other[`GCR_FENCE_ASV] = 1'b1;
      other[`GCR_FENCE_ASID] = 16'd6;
      same = other;
      same[`GCR_FENCE_ASID] = 16'd5;
      drain_case(r, ok_page(`GCR_SIZE_4K, `GCR_SIZE_4K, 0), hit, other, same, "other asid");

      // another page, then an address inside the same 2 MiB page
      r = make_req(c, 47'h1a200 + 47'(hit * 16), `GCR_ACC_LOAD, `GCR_PRIV_S);
      other = base;
      other[`GCR_FENCE_AV] = 1'b1;
      other[`GCR_FENCE_VPN] = 47'h1a400;
      same = other;
      same[`GCR_FENCE_VPN] = 47'h1a3ff;
      drain_case(r, ok_page(`GCR_SIZE_2M, `GCR_SIZE_2M, 0), hit, other, same, "other page");

      // a global page under an asid filter, then without one
      r = make_req(c, 47'h1a003 + 47'(hit * 16), `GCR_ACC_LOAD, `GCR_PRIV_S);
      other = base;
      other[`GCR_FENCE_ASV] = 1'b1;
      other[`GCR_FENCE_ASID] = 16'd5;
      same = base;
      drain_case(r, ok_page(`GCR_SIZE_4K, `GCR_SIZE_4K, 1), hit, other, same, "global page");
    end

    // a fault on a 2 MiB leaf counts as a non-global 4 KiB page of its own address
    r = make_req(c, 47'h1a605, `GCR_ACC_LOAD, `GCR_PRIV_S);
    x = ok_page(`GCR_SIZE_2M, `GCR_SIZE_2M, 1);
    x.status = `GCR_ST_PF;
    other = base;
    other[`GCR_FENCE_AV] = 1'b1;
    other[`GCR_FENCE_VPN] = 47'h1a606;
    same = other;
    same[`GCR_FENCE_VPN] = 47'h1a605;
    same[`GCR_FENCE_ASV] = 1'b1;
    same[`GCR_FENCE_ASID] = 16'd5;
    drain_case(r, x, 0, other, same, "fault");

    // an M-mode response carries no translation and matches no fence
    r = make_req(context_of(`GCR_KIND_S, 1, 5, 0), 47'h1a700, `GCR_ACC_LOAD, `GCR_PRIV_M);
    knob_rsp_ready = 0;
    issue(r);
    wait_cycles(5);
    fence_on_slot(base, 0);
    wait_cycles(3);
    if (fence_drain != '0) fail("drain raised for a response without a translation");
    knob_rsp_ready = 100;
    wait_idle();
  endtask

  // g-stage mxr history: an entry filled with it serves only requests with it
  task automatic test_gmxr_history();
    context_t c;
    req_t r;
    xres_t x;
    int result;
    $display("test: g-stage mxr history");
    set_knobs_quiet();
    flush_all();
    for (int kind = 1; kind < 3; kind++) begin
      c = context_of(2'(kind), 0, 1, 7);
      r = make_req(c, 47'hf200 + 47'(kind), `GCR_ACC_LOAD, `GCR_PRIV_S);
      r.gmxr = 1;
      x = ok_page(0, 0, 0);
      x.gperm[`GCR_GS_R] = 1'b0;
      world_override[page_key(r)] = x;
      run_one(r, result);
      r = make_req(c, 47'hf200 + 47'(kind), `GCR_ACC_LOAD, `GCR_PRIV_S);
      r.gmxr = 0;
      run_one(r, result);
      if (result == OUT_HIT) fail("entry filled with g-stage mxr served a request without it");
      r = make_req(c, 47'hf200 + 47'(kind), `GCR_ACC_FETCH, `GCR_PRIV_S);
      r.gmxr = 1;
      run_one(r, result);
      if (result != OUT_HIT) fail("entry filled with g-stage mxr missed a request with it");
    end
    // an entry filled without it serves both
    c = context_of(`GCR_KIND_VS, 0, 1, 7);
    r = make_req(c, 47'hf210, `GCR_ACC_LOAD, `GCR_PRIV_S);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    run_one(r, result);
    r.id = 32'(next_id++);
    r.gmxr = 1;
    run_one(r, result);
    if (result != OUT_HIT) fail("entry filled without g-stage mxr missed a request with it");
  endtask

  // 64 KiB pages: every page of a range hits one entry, overlapping fills keep one entry, and
  // a fence of any page removes it
  task automatic napot_fill(context_t c, logic [46:0] vpn, logic [2:0] size, logic [2:0] s1size,
                            output xres_t x);
    req_t r;
    int result;
    r = make_req(c, vpn, `GCR_ACC_LOAD, `GCR_PRIV_S);
    x = ok_page(size, s1size, 0);
    world_override[page_key(r)] = x;
    run_one(r, result);
    if (result != OUT_MISS) fail($sformatf("fill of page %h did not miss", vpn));
  endtask

  task automatic napot_expect(context_t c, logic [46:0] base, int count, int expected, string what);
    int hits;
    logic [63:0] mask;
    probe_pages(c, base, count, hits, mask);
    if (hits != expected) fail($sformatf("%s: %0d of %0d pages hit, expected %0d", what, hits, count, expected));
  endtask

  task automatic test_napot();
    logic [46:0] base;
    xres_t x;
    $display("test: 64 KiB pages");
    set_knobs_quiet();
    set_quota_all(L1_ENTRIES);
    base = 47'h52340;

    // a hit on each of the sixteen pages, for every kind
    for (int kind = 0; kind < 3; kind++) begin
      context_t c;
      int walked;
      flush_all();
      c = context_of(2'(kind), 0, 1, 7);
      walked = rnd(16);
      napot_fill(c, base + 47'(walked), `GCR_SIZE_64K, `GCR_SIZE_64K, x);
      for (int page = 0; page < 16; page++) begin
        int result;
        run_one(make_req(c, base + 47'(page), `GCR_ACC_LOAD, `GCR_PRIV_S), result);
        if (result != OUT_HIT) fail($sformatf("kind %0d page %0d of a 64 KiB entry missed", kind, page));
      end
      // the neighbouring ranges are not covered
      napot_expect(c, base - 47'd1, 1, 0, "page below a 64 KiB range");
      napot_expect(c, base + 47'd16, 1, 0, "page above a 64 KiB range");
    end

    // a 4 KiB entry, then a 64 KiB fill of its range: the 64 KiB entry serves every page
    for (int variant = 0; variant < 2; variant++) begin
      context_t c;
      int narrow;
      int wide;
      flush_all();
      c = context_of(variant == 0 ? `GCR_KIND_S : `GCR_KIND_VS, 1 % NDOMAINS, 2, 9);
      narrow = rnd(16);
      wide = (narrow + 1 + rnd(15)) % 16;
      napot_fill(c, base + 47'(narrow), `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_fill(c, base + 47'(wide), `GCR_SIZE_64K, `GCR_SIZE_64K, x);
      napot_expect(c, base, 16, 16, "4 KiB then 64 KiB");
    end

    // several 4 KiB entries under one 64 KiB fill at quota: every one of them leaves, so a
    // later fill takes a free entry and the 64 KiB entry stays
    if (L1_ENTRIES >= 4) begin
      context_t c;
      flush_all();
      quota_value[0] = 7'd3;
      wait_cycles(2);
      c = context_of(`GCR_KIND_S, 0, 3, 0);
      napot_fill(c, base + 47'd2, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_fill(c, base + 47'd5, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_fill(c, base + 47'd9, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_fill(c, base + 47'd12, `GCR_SIZE_64K, `GCR_SIZE_64K, x);
      napot_fill(c, base + 47'h100, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_fill(c, base + 47'h200, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_expect(c, base, 16, 16, "64 KiB over three 4 KiB entries");
      napot_expect(c, base + 47'h100, 1, 1, "fill after the replacement");
      napot_expect(c, base + 47'h200, 1, 1, "second fill after the replacement");
      set_quota_all(L1_ENTRIES);
      wait_cycles(2);
    end

    // both misses outstanding, answered 64 KiB first (the 4 KiB fill replaces it and the
    // other pages miss) and 4 KiB first (the 64 KiB fill replaces it)
    for (int order = 0; order < 2; order++) begin
      context_t c;
      int narrow;
      int wide;
      req_t first;
      req_t second;
      flush_all();
      c = context_of(`GCR_KIND_S, 0, 1, 0);
      narrow = rnd(16);
      wide = (narrow + 1 + rnd(15)) % 16;
      first = make_req(c, base + 47'(order == 0 ? wide : narrow), `GCR_ACC_LOAD, `GCR_PRIV_S);
      second = make_req(c, base + 47'(order == 0 ? narrow : wide), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(first)] = ok_page(order == 0 ? `GCR_SIZE_64K : `GCR_SIZE_4K,
                                                order == 0 ? `GCR_SIZE_64K : `GCR_SIZE_4K, 0);
      world_override[page_key(second)] = ok_page(order == 0 ? `GCR_SIZE_4K : `GCR_SIZE_64K,
                                                 order == 0 ? `GCR_SIZE_4K : `GCR_SIZE_64K, 0);
      knob_delay_min = 20;
      knob_delay_max = 20;
      issue(first);
      issue(second);
      wait_idle();
      knob_delay_min = 5;
      knob_delay_max = 5;
      if (outcome[int'(first.id)] != OUT_MISS || outcome[int'(second.id)] != OUT_MISS) begin
        fail("overlapping misses not both sent");
      end else if (answer_cycle_of[int'(first.id)] >= answer_cycle_of[int'(second.id)]) begin
        fail("overlapping misses answered out of order");
      end
      napot_expect(c, base, 16, order == 0 ? 1 : 16,
                   order == 0 ? "64 KiB then 4 KiB" : "4 KiB then 64 KiB, both outstanding");
    end

    // a fence of each page removes the entry, for each fence type and its kind
    for (int type_index = 0; type_index < 3; type_index++) begin
      for (int page = 0; page < 16; page++) begin
        context_t c;
        logic [`GCR_FENCE_W-1:0] f;
        flush_all();
        c = context_of(2'(type_index), 0, 1, 7);
        napot_fill(c, base + 47'(rnd(16)), `GCR_SIZE_64K, `GCR_SIZE_64K, x);
        napot_fill(c, base + 47'd16 + 47'(page), `GCR_SIZE_4K, `GCR_SIZE_4K, x);
        f = '0;
        f[`GCR_FENCE_TYPE] = 2'(type_index);
        f[`GCR_FENCE_AV] = 1'b1;
        f[`GCR_FENCE_VPN] = base + 47'(page);
        f[`GCR_FENCE_VMV] = type_index != 0;
        f[`GCR_FENCE_VMID] = c.vmid;
        f[`GCR_FENCE_ASV] = type_index == 0 && chance(50);
        f[`GCR_FENCE_ASID] = c.asid;
        fence_now(f);
        napot_expect(c, base, 16, 0, $sformatf("fence type %0d of page %0d", type_index, page));
        napot_expect(c, base + 47'd16 + 47'(page), 1, 1, "4 KiB entry beside a fenced 64 KiB range");
      end
    end

    // a vs entry of a napot first-stage leaf over a 4 KiB g-stage page is its own page only
    begin
      context_t c;
      logic [`GCR_FENCE_W-1:0] f;
      int own;
      int other;
      flush_all();
      c = context_of(`GCR_KIND_VS, 0, 1, 7);
      own = rnd(16);
      other = (own + 1 + rnd(15)) % 16;
      napot_fill(c, base + 47'(own), `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_expect(c, base + 47'(other), 1, 0, "another page of a napot leaf over a 4 KiB g-stage page");
      f = '0;
      f[`GCR_FENCE_TYPE] = `GCR_FENCE_VVMA;
      f[`GCR_FENCE_AV] = 1'b1;
      f[`GCR_FENCE_VPN] = base + 47'(other);
      f[`GCR_FENCE_VMID] = c.vmid;
      fence_now(f);
      napot_expect(c, base + 47'(own), 1, 1, "vs 4 KiB entry after a fence of another page of its range");
      f[`GCR_FENCE_VPN] = base + 47'(own);
      fence_now(f);
      napot_expect(c, base + 47'(own), 1, 0, "vs 4 KiB entry after a fence of its page");
    end
  endtask

  // A 64 KiB fill over a 4 KiB entry of its range, while the domain's other entries are marked
  // by hits, is the entry used last, so the next fill at quota replaces one of the others. The
  // 4 KiB entry is filled first, second or third, so the 64 KiB entry takes each of the three
  // places that the domain holds.
  task automatic test_napot_recent_use();
    logic [46:0] base;
    logic [46:0] others[2];
    context_t c;
    xres_t x;
    int hits;
    int result;
    logic [63:0] mask;
    $display("test: recent use of a 64 KiB fill over a smaller entry");
    set_knobs_quiet();
    base = 47'h61a40;
    others[0] = base + 47'h100;
    others[1] = base + 47'h101;
    c = context_of(`GCR_KIND_S, 2 % NDOMAINS, 5, 0);
    for (int narrow_slot = 0; narrow_slot < 3; narrow_slot++) begin
      int other_index;
      reset_dut(2);
      set_quota_all(3);
      wait_cycles(2);
      other_index = 0;
      for (int slot = 0; slot < 3; slot++) begin
        if (slot == narrow_slot) begin
          napot_fill(c, base + 47'd7, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
        end else begin
          napot_fill(c, others[other_index], `GCR_SIZE_4K, `GCR_SIZE_4K, x);
          other_index++;
        end
      end

      // mark the other two entries, then the 64 KiB fill
      for (int k = 0; k < 2; k++) begin
        run_one(make_req(c, others[k], `GCR_ACC_LOAD, `GCR_PRIV_S), result);
        if (result != OUT_HIT) fail($sformatf("entry %h missed before the 64 KiB fill", others[k]));
      end
      napot_fill(c, base + 47'd11, `GCR_SIZE_64K, `GCR_SIZE_64K, x);

      // a fill at quota must not take the 64 KiB entry
      napot_fill(c, base + 47'h200, `GCR_SIZE_4K, `GCR_SIZE_4K, x);
      napot_expect(c, base, 16, 16,
                   $sformatf("64 KiB entry used last, 4 KiB entry in slot %0d", narrow_slot));
      napot_expect(c, base + 47'h200, 1, 1, "fill after the 64 KiB entry");
      probe_pages(c, others[0], 2, hits, mask);
      if (hits != 1) fail($sformatf("%0d of the two older entries kept at quota 3", hits));
    end
    set_quota_all(L1_ENTRIES);
    wait_cycles(2);
  endtask

  // Sv57 and Sv57x4 address checks, for kinds S, VS and G
  task automatic range_case(context_t c, logic [63:0] va, bit fault, int fault_kind, string what);
    req_t r;
    int result;
    int id;
    r = make_req(c, '0, `GCR_ACC_LOAD, `GCR_PRIV_S);
    r.va = va;
    id = int'(r.id);
    world_override[page_key(r)] = ok_page(0, 0, 0);
    run_one(r, result);
    if (!answer_of.exists(id)) begin
      fail($sformatf("%s: no answer", what));
    end else if (fault) begin
      if (result != OUT_IMMEDIATE) fail($sformatf("%s: looked up, expected an address fault", what));
      if (!answer_of[id][`GCR_XRSP_FAULT] || answer_of[id][`GCR_XRSP_CAUSE] != cause_of(`GCR_ACC_LOAD, fault_kind)) begin
        fail($sformatf("%s: answer %h, expected fault kind %0d", what, answer_of[id], fault_kind));
      end
      // a kind-g address fault reports the whole gpa as it came
      if (answer_of[id][`GCR_XRSP_GPA] != ((fault_kind == 2) ? va : 64'd0)) begin
        fail($sformatf("%s: gpa %h, expected %h", what, answer_of[id][`GCR_XRSP_GPA],
                       (fault_kind == 2) ? va : 64'd0));
      end
    end else if (result == OUT_IMMEDIATE) begin
      fail($sformatf("%s: answered without a lookup", what));
    end
  endtask

  task automatic test_sv57_ranges();
    context_t s_ctx;
    context_t vs_ctx;
    context_t vs48_ctx;
    context_t g_ctx;
    context_t g48_ctx;
    $display("test: sv57 canonical checks and sv57x4 gpa range");
    set_knobs_quiet();
    flush_all();
    s_ctx = context_of(`GCR_KIND_S, 0, 1, 0);
    s_ctx.s1mode = `GCR_MODE_SV57;
    vs_ctx = context_of(`GCR_KIND_VS, 0, 1, 7);
    vs_ctx.s1mode = `GCR_MODE_SV57;
    vs_ctx.gmode = `GCR_MODE_SV57;
    vs48_ctx = vs_ctx;
    vs48_ctx.s1mode = `GCR_MODE_SV48;
    g_ctx = context_of(`GCR_KIND_G, 0, 1, 7);
    g_ctx.gmode = `GCR_MODE_SV57;
    g48_ctx = g_ctx;
    g48_ctx.gmode = `GCR_MODE_SV48;
    for (int k = 0; k < 2; k++) begin
      context_t c;
      c = k ? vs_ctx : s_ctx;
      range_case(c, 64'h00ff_ffff_ffff_f000, 0, 0, "sv57 top of the lower half");
      range_case(c, 64'hff00_0000_0000_0000, 0, 0, "sv57 bottom of the upper half");
      range_case(c, 64'h0100_0000_0000_0000, 1, 1, "sv57 bit 56 without its sign");
      range_case(c, 64'h0200_0000_0000_0000, 1, 1, "sv57 bit 57 alone");
      range_case(c, 64'hfeff_ffff_ffff_f000, 1, 1, "sv57 bit 56 clear under a set sign");
      range_case(c, 64'h7f00_0000_0000_0000, 1, 1, "sv57 bit 63 clear");
      range_case(c, 64'h0000_8000_0000_0000, 0, 0, "sv57 address above the sv48 range");
    end
    // the first stage decides the canonical rule whatever the g stage
    range_case(vs48_ctx, 64'h0000_8000_0000_0000, 1, 1, "sv48 over sv57x4 above the sv48 range");
    range_case(g_ctx, 64'h07ff_ffff_ffff_f000, 0, 0, "sv57x4 last gpa page");
    range_case(g_ctx, 64'h0400_0000_0000_0123, 0, 0, "sv57x4 gpa bit 58");
    range_case(g_ctx, 64'h0800_0000_0000_0abc, 1, 2, "sv57x4 gpa bit 59");
    range_case(g_ctx, 64'hf000_0000_1234_5678, 1, 2, "sv57x4 gpa bits 63:60");
    range_case(g_ctx, 64'h8000_0000_0000_0000, 1, 2, "sv57x4 gpa bit 63");
    range_case(g48_ctx, 64'h0004_0000_0000_0fed, 1, 2, "sv48x4 gpa bit 50");
    range_case(g48_ctx, 64'h0400_0000_0000_0001, 1, 2, "sv48x4 gpa bit 58");
    wait_idle();
  endtask

  // 256 TiB entries: hits over the whole range, fences anywhere in it, first-stage size
  // under hfence.vvma and the newest fill over one
  function automatic logic [46:0] in_range_of(logic [46:0] vpn);
    return {vpn[46:36], 36'(rnd64())};
  endfunction

  task automatic probe_256t(context_t c, logic [46:0] vpn, xres_t x, bit expect_hit, string what);
    req_t r;
    int result;
    int id;
    logic [63:0] mask;
    r = make_req(c, vpn, `GCR_ACC_LOAD, `GCR_PRIV_S);
    id = int'(r.id);
    if (!expect_hit) begin
      probe_pages(c, vpn, 1, result, mask);
      if (result != 0) fail($sformatf("%s: page %h hit", what, vpn));
      return;
    end
    run_one(r, result);
    if (result != OUT_HIT) fail($sformatf("%s: page %h missed", what, vpn));
    else if (answer_of[id][`GCR_XRSP_PA] != {x.ppn[43:36], r.va[47:0]}) begin
      fail($sformatf("%s: pa %h, expected %h", what, answer_of[id][`GCR_XRSP_PA], {x.ppn[43:36], r.va[47:0]}));
    end
  endtask

  task automatic test_256t();
    logic [46:0] base;
    logic [46:0] other;
    xres_t x;
    xres_t kept;
    context_t c;
    logic [`GCR_FENCE_W-1:0] f;
    $display("test: 256 TiB pages");
    set_knobs_quiet();
    set_quota_all(L1_ENTRIES);

    // a hit anywhere in the range, for every kind, and a fence anywhere in it removes it
    for (int kind = 0; kind < 3; kind++) begin
      flush_all();
      c = context_of(2'(kind), 0, 1, 7);
      c.s1mode = (kind == `GCR_KIND_G) ? 4'd0 : `GCR_MODE_SV57;
      c.gmode = (kind == `GCR_KIND_S) ? 4'd0 : `GCR_MODE_SV57;
      // sv57 keeps page number bits 46:44 equal; a gpa may use them
      base = {(kind == `GCR_KIND_G) ? 3'b101 : 3'b000, 8'h5a, 36'(rnd64())};
      napot_fill(c, base, `GCR_SIZE_256T, `GCR_SIZE_256T, x);
      for (int k = 0; k < 8; k++) probe_256t(c, in_range_of(base), x, 1, "256 TiB entry");
      probe_256t(c, {base[46:36], 36'd0}, x, 1, "first page of a 256 TiB entry");
      probe_256t(c, {base[46:36], {36{1'b1}}}, x, 1, "last page of a 256 TiB entry");
      probe_256t(c, base ^ (47'd1 << 36), x, 0, "page past a 256 TiB entry");
      probe_256t(c, base ^ (47'd1 << 43), x, 0, "page far from a 256 TiB entry");
      f = '0;
      f[`GCR_FENCE_TYPE] = (kind == `GCR_KIND_S) ? `GCR_FENCE_SFENCE
                         : ((kind == `GCR_KIND_VS) ? `GCR_FENCE_VVMA : `GCR_FENCE_GVMA);
      f[`GCR_FENCE_AV] = 1'b1;
      f[`GCR_FENCE_VMID] = c.vmid;
      f[`GCR_FENCE_VMV] = 1'b1;
      // outside the range first, which keeps it
      f[`GCR_FENCE_VPN] = base ^ (47'd1 << 37);
      fence_now(f);
      probe_256t(c, in_range_of(base), x, 1, "256 TiB entry after a fence outside it");
      f[`GCR_FENCE_VPN] = in_range_of(base);
      fence_now(f);
      probe_256t(c, base, x, 0, "256 TiB entry after a fence inside it");
    end

    // a vs entry keeps its first-stage size for hfence.vvma: 256 TiB is removed by a fence
    // of bit 30 of its address, a 512 GiB one is not
    flush_all();
    c = context_of(`GCR_KIND_VS, 0, 1, 7);
    c.s1mode = `GCR_MODE_SV57;
    c.gmode = `GCR_MODE_SV57;
    base = {3'b000, 8'h33, 36'h1_2345_6789};
    other = {3'b000, 8'h44, 36'h9_8765_4321};
    napot_fill(c, base, `GCR_SIZE_4K, `GCR_SIZE_256T, x);
    napot_fill(c, other, `GCR_SIZE_4K, `GCR_SIZE_512G, kept);
    f = '0;
    f[`GCR_FENCE_TYPE] = `GCR_FENCE_VVMA;
    f[`GCR_FENCE_AV] = 1'b1;
    f[`GCR_FENCE_VMID] = c.vmid;
    f[`GCR_FENCE_VPN] = other ^ (47'd1 << 30);
    fence_now(f);
    f[`GCR_FENCE_VPN] = base ^ (47'd1 << 30);
    fence_now(f);
    napot_expect(c, base, 1, 0, "vs entry of a 256 TiB first-stage leaf after a fence in that leaf");
    napot_expect(c, other, 1, 1, "vs entry of a 512 GiB first-stage leaf after a fence outside that leaf");

    // newest fill: a store over a clean 256 TiB entry walks privately and gets a dirty 4 KiB page
    flush_all();
    world_private.delete();
    c = context_of(`GCR_KIND_S, 4'(5 % NDOMAINS), 3, 0);
    c.s1mode = `GCR_MODE_SV57;
    begin
      req_t r;
      base = {3'b000, 8'h77, 36'h0_0000_7c05};
      r = svadu_req(c, base, `GCR_ACC_LOAD, 0, 0);
      world_override[page_key(r)] = page_with(`GCR_SIZE_256T, 1, 0, 1, 1);
      svadu_case(r, OUT_MISS, 1, 0, "clean 256 TiB fill");
      other = in_range_of(base);
      svadu_case(svadu_req(c, other, `GCR_ACC_LOAD, 0, 0), OUT_HIT, 0, 0, "hit in the 256 TiB entry");
      r = svadu_req(c, other, `GCR_ACC_STORE, 1, 0);
      world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
      svadu_case(r, OUT_FORCED, 1, 0, "store over a clean 256 TiB entry");
      svadu_case(svadu_req(c, other, `GCR_ACC_STORE, 0, 0), OUT_HIT, 0, 0, "store hits the dirty 4 KiB entry");
      napot_expect(c, in_range_of(base), 1, 0, "256 TiB entry cleared by a 4 KiB fill");
    end
    world_private.delete();

    // A domain that holds no entry is not cached in an l1 full of another domain's entries,
    // and is cached once a lowered quota has flushed the other domain.
    flush_all();
    c = context_of(`GCR_KIND_S, 4'(1 % NDOMAINS), 1, 0);
    c.s1mode = `GCR_MODE_SV57;
    base = {3'b000, 8'h43, 36'(rnd64())};
    fill_pages(context_of(`GCR_KIND_S, 0, 1, 0), 47'h6000, L1_ENTRIES);
    napot_fill(c, base, `GCR_SIZE_256T, `GCR_SIZE_256T, x);
    napot_fill(c, base, `GCR_SIZE_256T, `GCR_SIZE_256T, x);
    napot_expect(context_of(`GCR_KIND_S, 0, 1, 0), 47'h6000, L1_ENTRIES, L1_ENTRIES,
                 "full l1 of another domain after two 256 TiB fills");
    @(negedge clk);
    quota_value[0] = 7'(L1_ENTRIES / 2);
    sched_flush_cycle = cycle + 1;
    sched_flush = '0;
    sched_flush[0] = 1'b1;
    wait_cycles(2);
    napot_fill(c, base, `GCR_SIZE_256T, `GCR_SIZE_256T, x);
    for (int k = 0; k < 4; k++) begin
      probe_256t(c, in_range_of(base), x, 1, "256 TiB entry after the other domain's quota was lowered");
    end
    set_quota_all(L1_ENTRIES);
  endtask

  // The whole gpa of a guest-page fault: from the walk's page number and the request offset,
  // above 2^50 as well, on the port and in the fault record
  task automatic gpa_case(context_t c, logic [46:0] vpn, xres_t x, string what);
    req_t r;
    int result;
    int id;
    logic [63:0] expected;
    r = make_req(c, vpn, `GCR_ACC_LOAD, `GCR_PRIV_S);
    id = int'(r.id);
    world_override[page_key(r)] = x;
    knob_walk = 100;
    run_one(r, result);
    knob_walk = 50;
    expected = {5'b0, x.gpage, x.impl ? x.ppn[11:0] : r.va[11:0]};
    if (!answer_of.exists(id)) fail($sformatf("%s: no answer", what));
    else if (answer_of[id][`GCR_XRSP_GPA] != expected || answer_of[id][`GCR_XRSP_CAUSE] != cause_of(`GCR_ACC_LOAD, 2)) begin
      fail($sformatf("%s: answer %h, expected a guest-page fault at %h", what, answer_of[id], expected));
    end
  endtask

  task automatic test_gpa_64();
    context_t c;
    xres_t x;
    $display("test: 64-bit guest-page fault addresses");
    set_knobs_quiet();
    flush_all();
    c = context_of(`GCR_KIND_VS, 0, 1, 7);
    c.s1mode = `GCR_MODE_SV57;
    c.gmode = `GCR_MODE_SV57;
    // a final fault of the walk, then an implicit one with the pte offset
    x = '0;
    x.status = `GCR_ST_GPF;
    x.gpage = 47'h7fff_ffff_f123;
    gpa_case(c, 47'h0_0000_0a01, x, "final gpa at the top of the sv57x4 range");
    x.gpage = 47'h0000_4000_0001;
    gpa_case(c, 47'h0_0000_0a02, x, "final gpa just above 2^50");
    x.impl = 1'b1;
    x.ppn = 44'h0000_0000_0ff8;
    x.gpage = 47'h4abc_def0_1234;
    gpa_case(c, 47'h0_0000_0a03, x, "implicit gpa above 2^58");
    // a g-stage permission failure on a walk
    x = ok_page(`GCR_SIZE_4K, `GCR_SIZE_4K, 0);
    x.gperm[`GCR_GS_R] = 1'b0;
    x.gperm[`GCR_GS_X] = 1'b0;
    x.gpage = 47'h6000_0000_0005;
    gpa_case(c, 47'h0_0000_0a04, x, "g-stage permission fault above 2^58");
    // a final fault of kind g under sv48x4 reports the gpa as before
    c = context_of(`GCR_KIND_G, 0, 1, 7);
    x = '0;
    x.status = `GCR_ST_GPF;
    x.gpage = 47'h0000_0012_3456;
    gpa_case(c, 47'h0000_0012_3456, x, "kind g gpa under sv48x4");
  endtask

  // Detach. A fence that finds an mshr busy in its context detaches it: a translation that it
  // then takes answers the request and is not filled, and a request that it sends later
  // goes out forced and detached. A request already offered when the fence comes keeps its
  // payload. An l2 response marked detached is not filled by any mshr.
  task automatic detach_one(req_t r, xres_t x, bit fence_matches, int s1_offset, int sends,
                            logic [1:0] last_flags, bit expect_filled, string what);
    int id;
    int mark;
    int due;
    int result;
    logic [`GCR_FENCE_W-1:0] f;
    req_t again;
    id = int'(r.id);
    f = '0;
    f[`GCR_FENCE_TYPE] = `GCR_FENCE_SFENCE;
    f[`GCR_FENCE_ASV] = 1'b1;
    f[`GCR_FENCE_ASID] = fence_matches ? r.asid : r.asid + 16'd1;
    // the fence address is another page: detach ignores it
    f[`GCR_FENCE_AV] = 1'b1;
    f[`GCR_FENCE_VPN] = r.va[58:12] ^ 47'h100;
    world_override[page_key(r)] = x;
    knob_walk = 100;
    knob_delay_min = 200;
    knob_delay_max = 200;
    issue(r);
    while (v_state[0] != ST_FLIGHT && v_state[1] != ST_FLIGHT) @(negedge clk);
    mark = cycle + 2;
    sched_fence_cycle = mark;
    sched_fence = f;
    wait_cycles(2);
    due = mark + 8;
    for (int m = 0; m < 2; m++) if (v_state[m] == ST_FLIGHT) rsp_due[m] = due;
    knob_s1_cycle = mark + s1_offset;
    while (cycle < due + 1) @(negedge clk);
    knob_s1_cycle = -1;
    knob_delay_min = 5;
    knob_delay_max = 5;
    wait_idle();
    knob_walk = 50;
    if (!grants_of.exists(id) || grants_of[id] != sends) begin
      fail($sformatf("%s: sent %0d times, expected %0d", what, grants_of.exists(id) ? grants_of[id] : 0, sends));
    end else if (sent_flags_of[id] != last_flags) begin
      fail($sformatf("%s: last send forced/detached %b, expected %b", what, sent_flags_of[id], last_flags));
    end
    if (!answer_of.exists(id) || answer_of[id][`GCR_XRSP_FAULT]) fail($sformatf("%s: not translated", what));
    again = r;
    again.id = 32'(next_id++);
    again.adue = 1'b0;
    again.acc = `GCR_ACC_LOAD;
    run_one(again, result);
    if ((result == OUT_HIT) != expect_filled) begin
      fail($sformatf("%s: page %s after the answer", what, expect_filled ? "not filled" : "filled"));
    end
  endtask

  task automatic test_detach();
    context_t c;
    req_t r;
    int id;
    int result;
    xres_t clean;
    $display("test: detached mshrs and responses");
    set_knobs_quiet();
    flush_all();
    world_private.delete();
    c = context_of(`GCR_KIND_S, 0, 1, 0);
    c.s1mode = `GCR_MODE_SV57;

    // a fill that entered s1 after the mark is taken and answers, but fills nothing
    detach_one(make_req(c, 47'h0_0001_d000, `GCR_ACC_LOAD, `GCR_PRIV_S), ok_page(0, 0, 0), 1, 1, 1, 2'b00, 0,
               "fresh fill at a detached mshr");
    // the same with a fence of another asid, which detaches nothing
    detach_one(make_req(c, 47'h0_0001_d001, `GCR_ACC_LOAD, `GCR_PRIV_S), ok_page(0, 0, 0), 0, 1, 1, 2'b00, 1,
               "fill with a fence of another context");
    // a fill from before the mark is discarded and the request goes again forced and detached
    detach_one(make_req(c, 47'h0_0001_d002, `GCR_ACC_LOAD, `GCR_PRIV_S), ok_page(0, 0, 0), 1, -1, 2, 2'b11, 0,
               "re-send of a detached mshr");
    // an update that the fresh result asks for is walked privately and still detached
    clean = page_with(`GCR_SIZE_4K, 1, 0, 1, 1);
    r = make_req(c, 47'h0_0001_d003, `GCR_ACC_STORE, `GCR_PRIV_S);
    r.adue = 1'b1;
    world_private[page_key(r)] = page_with(`GCR_SIZE_4K, 1, 1, 1, 1);
    detach_one(r, clean, 1, 1, 2, 2'b11, 0, "a/d re-send of a detached mshr");
    world_private.delete();

    // A request offered at the fence goes out detached and forced, whether it is granted
    // after the mark or in the mark cycle itself, and its answer is not filled.
    for (int at_mark = 0; at_mark < 2; at_mark++) begin
      r = make_req(c, 47'h0_0001_d004 + 47'(at_mark), `GCR_ACC_LOAD, `GCR_PRIV_S);
      id = int'(r.id);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_grant = 0;
      issue(r);
      while (v_state[0] != ST_SEND && v_state[1] != ST_SEND) @(negedge clk);
      wait_cycles(3);
      sched_fence_cycle = cycle + 1;
      sched_fence = '0;
      if (at_mark) sched_grant_cycle = cycle + 1;
      // the answer enters its bank in the cycle after the grant, behind the mark
      knob_s1_cycle = at_mark ? cycle + 2 : cycle + 6;
      wait_cycles(4);
      sched_grant_cycle = -1;
      knob_grant = 100;
      wait_idle();
      knob_s1_cycle = -1;
      if (!sent_flags_of.exists(id) || sent_flags_of[id] != 2'b11) begin
        fail($sformatf("request offered at the fence (grant at the mark %0d) not sent detached", at_mark));
      end
      if (!grants_of.exists(id) || grants_of[id] != 1) begin
        fail($sformatf("request offered at the fence (grant at the mark %0d) granted more than once", at_mark));
      end
      run_one(make_req(c, 47'h0_0001_d004 + 47'(at_mark), `GCR_ACC_LOAD, `GCR_PRIV_S), result);
      if (result == OUT_HIT) fail("answer of a request offered at the fence was filled");
    end

    // a response marked detached is not filled, without a fence
    for (int walk = 0; walk < 2; walk++) begin
      r = make_req(c, 47'h0_0001_d010 + 47'(walk), `GCR_ACC_LOAD, `GCR_PRIV_S);
      world_override[page_key(r)] = ok_page(0, 0, 0);
      knob_walk = walk ? 100 : 0;
      knob_rsp_detach = 100;
      run_one(r, result);
      knob_rsp_detach = 0;
      if (result != OUT_MISS) fail("first access to a page must miss");
      run_one(make_req(c, r.va[58:12], `GCR_ACC_LOAD, `GCR_PRIV_S), result);
      if (result == OUT_HIT) fail($sformatf("detached response (walk %0d) filled", walk));
      run_one(make_req(c, r.va[58:12], `GCR_ACC_LOAD, `GCR_PRIV_S), result);
      if (result != OUT_HIT) fail($sformatf("response after a detached one (walk %0d) not filled", walk));
    end
    knob_walk = 50;
  endtask

  // permission and cause sweep over fresh pages
  task automatic test_permissions(int count);
    $display("test: permissions and causes");
    set_knobs_quiet();
    knob_delay_min = 1;
    knob_delay_max = 6;
    knob_walk = 50;
    for (int i = 0; i < count; i++) begin
      context_t c;
      req_t r;
      xres_t x;
      logic [1:0] kind;
      if (i % 200 == 0) flush_all();
      kind = 2'(rnd(3));
      c = context_of(kind, 4'(rnd(NDOMAINS)), 16'(rnd(4)), 14'(rnd(4)));
      if (kind != `GCR_KIND_S && chance(20)) c.gmode = (kind == `GCR_KIND_VS) ? 4'd0 : 4'd8;
      if (kind == `GCR_KIND_VS && chance(30)) c.s1mode = 4'd8;
      r = make_req(c, 47'(i % 64) + 47'he000, 2'(rnd(4)), chance(50) ? `GCR_PRIV_U : `GCR_PRIV_S);
      r.sum = chance(50);
      r.mxr = chance(50);
      r.gmxr = chance(50);
      r.adue = chance(40);
      r.gadue = chance(40);
      x = '0;
      x.status = chance(70) ? `GCR_ST_OK : 2'(rnd(4));
      x.ppn = 44'(rnd64());
      x.size = 3'(rnd(5));
      x.s1size = x.size;
      x.s1perm = 7'(rnd(128));
      x.s1perm[`GCR_S1_A] = chance(95);
      if (x.s1perm[`GCR_S1_W]) x.s1perm[`GCR_S1_R] = 1'b1;
      x.gperm = 6'(rnd(64));
      x.gperm[`GCR_GS_U] = chance(95);
      x.gperm[`GCR_GS_A] = chance(95);
      if (kind == `GCR_KIND_S) x.gperm = '0;
      if (kind == `GCR_KIND_G) x.s1perm = '0;
      x.gpage = 47'(rnd64());
      x.impl = chance(50);
      x.abit = x.status == `GCR_ST_GPF && x.impl && chance(40);
      x.implw = x.impl && !x.abit && chance(30);
      x.s1valid = kind == `GCR_KIND_VS ? chance(50) : kind == `GCR_KIND_S;
      world_override[page_key(r)] = x;
      issue(r);
      // a repeat of the same page from the l1 with another access
      if (chance(50)) begin
        req_t again;
        again = r;
        again.id = 32'(next_id++);
        again.acc = 2'(rnd(4));
        again.priv = chance(50) ? `GCR_PRIV_U : `GCR_PRIV_S;
        again.sum = chance(50);
        again.mxr = chance(50);
        again.gmxr = chance(50);
        again.adue = chance(40);
        again.gadue = chance(40);
        issue(again);
      end
      if (i % 4 == 3) wait_idle();
    end
    wait_idle();
  endtask

  // requests that are answered without a lookup
  task automatic test_immediate(int count);
    $display("test: errors, canonical checks, machine mode and bare");
    set_knobs_quiet();
    for (int i = 0; i < count; i++) begin
      context_t c;
      req_t r;
      c = context_of(2'(rnd(3)), 4'(rnd(16)), 16'(1), 14'(1));
      c.s1mode = (c.virt && c.s1mode == 0) ? 4'd0 : 4'(chance(70) ? 8 + rnd(3) : rnd(16));
      c.gmode = 4'(chance(70) ? 8 + rnd(3) : rnd(16));
      if (chance(20)) c.s1mode = 0;
      if (chance(20)) c.gmode = 0;
      r = make_req(c, 47'(rnd64()), 2'(rnd(4)), 2'(rnd(4)));
      case (rnd(7))
        0: r.va = 64'(rnd64());
        1: r.va[63:38] = 26'(chance(50) ? 0 : -1) ^ (26'd1 << rnd(26));
        2: r.va[63:47] = 17'(chance(50) ? 0 : -1) ^ (17'd1 << rnd(17));
        3: r.va[63:41] = 23'd1 << rnd(23);
        4: r.va[63:56] = 8'(chance(50) ? 0 : -1) ^ (8'd1 << rnd(8));
        5: r.va[63:59] = 5'd1 << rnd(5);
        default: r.va[63:50] = 14'd1 << rnd(14);
      endcase
      world_override[page_key(r)] = ok_page(0, 0, 0);
      issue(r);
    end
    wait_idle();
    // machine mode, bare satp, and bare vsatp with bare hgatp
    for (int k = 0; k < 3; k++) begin
      context_t c;
      req_t r;
      c = context_of(k == 2 ? `GCR_KIND_G : `GCR_KIND_S, 0, 1, 1);
      c.s1mode = (k == 0) ? 4'd8 : 4'd0;
      c.gmode = 4'd0;
      r = make_req(c, 47'(rnd64()), 2'(rnd(4)), k == 0 ? `GCR_PRIV_M : `GCR_PRIV_S);
      r.va = rnd64();
      issue(r);
    end
    // the first address past each mode's range and the last one inside it
    for (int mode = 0; mode < 6; mode++) begin
      for (int in_range = 0; in_range < 2; in_range++) begin
        context_t c;
        req_t r;
        int top;
        int tops[6];
        tops = '{38, 47, 56, 41, 50, 59};
        c = context_of(mode < 3 ? `GCR_KIND_S : `GCR_KIND_G, 0, 1, 1);
        if (mode < 3) c.s1mode = 4'(8 + mode);
        else c.gmode = 4'(8 + mode - 3);
        top = tops[mode];
        r = make_req(c, '0, `GCR_ACC_LOAD, `GCR_PRIV_S);
        r.va = in_range ? (64'd1 << top) - 64'h1000 : (64'd1 << top);
        if (mode < 3 && in_range) r.va = ~r.va & ~64'hfff;
        world_override[page_key(r)] = ok_page(0, 0, 0);
        issue(r);
      end
    end
    wait_idle();
  endtask

  // reset in the middle of traffic and a request in the first cycle after it
  task automatic test_reset_traffic();
    $display("test: reset under traffic");
    set_knobs_quiet();
    build_pool();
    knob_random_traffic = 1;
    knob_delay_min = 2;
    knob_delay_max = 12;
    knob_retry = 10;
    for (int i = 0; i < 6; i++) begin
      wait_cycles(30 + rnd(40));
      @(negedge clk);
      sched_reset_cycle = cycle + 1;
      sched_reset_length = 1 + rnd(3);
      while (reset_countdown != 0 || sched_reset_cycle >= 0) @(negedge clk);
      // a request waits at the port through the reset
      if (!req_driving) req_q.push_back(random_request());
    end
    knob_random_traffic = 0;
    wait_idle();
  endtask

  // long random traffic
  task automatic test_random(int cycles_to_run);
    $display("test: random traffic");
    set_knobs_quiet();
    build_pool();
    knob_random_traffic = 1;
    knob_random_events = 1;
    knob_noise_wake = 3;
    knob_inflight_wake = 30;
    for (int phase = 0; phase < cycles_to_run / 2000; phase++) begin
      knob_req_rate = 20 + rnd(81);
      knob_rsp_ready = chance(25) ? 100 : 10 + rnd(91);
      knob_grant = 20 + rnd(81);
      knob_retry = rnd(25);
      knob_delay_min = 1 + rnd(5);
      knob_delay_max = knob_delay_min + rnd(30);
      knob_walk = rnd(101);
      knob_rsp_detach = chance(30) ? rnd(10) : 0;
      knob_fence_rate = chance(30) ? 20 : rnd(6);
      // a/d enables in about half of the phases, with private walks that update or retry
      knob_enables = chance(50) ? 0 : 20 + rnd(81);
      knob_update = 1;
      knob_uretry = rnd(15);
      // pacing in about half of the phases, with the other l1's releases and a blocked port
      knob_peer = chance(50) ? 5 + rnd(20) : 0;
      knob_blocked = chance(30) ? rnd(10) : 0;
      knob_offer = chance(50) ? 100 : rnd(101);
      for (int d = 0; d < NDOMAINS; d++) begin
        ct_en_value[d] = knob_peer > 0 && chance(60);
        ct_dl_value[d] = random_deadline();
      end
      if (phase % 4 == 3) build_pool();
      wait_cycles(2000);
    end
    knob_random_traffic = 0;
    knob_random_events = 0;
    wait_idle();
    knob_enables = 0;
    knob_update = 0;
    knob_uretry = 0;
    set_quota_all(L1_ENTRIES);
    set_pacing_off();
  endtask

  function automatic void require(bit ok, string what);
    if (!ok) fail($sformatf("not covered: %s", what));
  endfunction

  function automatic void check_coverage();
    for (int a = 0; a < 4; a++) begin
      for (int k = 0; k < 4; k++) require(cov_cause[a][k] > 0, $sformatf("access %0d result %0d", a, k));
    end
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 4; k++) require(cov_source[s][k] > 0, $sformatf("source %0d result %0d", s, k));
    end
    for (int v = 0; v < 2; v++) begin
      require(cov_sum[v] > 0, "sum decides");
      require(cov_mxr[v] > 0, "mxr decides");
      require(cov_gmxr[v] > 0, "gmxr decides");
    end
    for (int k = 0; k < 4; k++) require(cov_class[k] > 0, $sformatf("request class %0d", k));
    for (int o = 0; o < 7; o++) require(cov_stale_offset[o] > 0, $sformatf("response at fence %0d", o - 3));
    for (int t = 0; t < 3; t++) begin
      for (int k = 0; k < 8; k++) require(cov_fence[t][k] > 0, $sformatf("fence type %0d filters %0d", t, k));
    end
    require(cov_retry_latched > 0, "retry after a latched wake-up");
    require(cov_retry_waited > 0, "retry waiting for a wake-up");
    require(cov_forced_hit > 0, "forced walk from an l1 hit");
    require(cov_forced_l2 > 0, "forced walk from an l2 hit");
    require(cov_domain_flush > 0, "domain flush");
    require(cov_reset_traffic > 0, "reset under traffic");
    require(cov_first_after_reset > 0, "request in the first cycle after reset");
    require(cov_replace_larger > 0, "fill replacing a larger entry");
    require(cov_replace_equal > 0, "fill replacing an entry of its own size");
    require(cov_napot_over > 0, "4 KiB fill replacing a 64 KiB entry");
    require(cov_replace_smaller > 0, "fill replacing smaller entries");
    require(cov_napot_replace > 0, "64 KiB fill replacing a 4 KiB entry");
    require(cov_napot_hit > 0, "hit on a 64 KiB entry");
    require(cov_napot_fence_other > 0, "64 KiB entry removed by a fence of another page");
    require(cov_napot_s1_own_page > 0, "vs entry of a napot first-stage leaf kept by a fence of another page");
    require(cov_quota_zero > 0, "quota zero");
    require(cov_replace > 0, "replacement");
    require(cov_held_full > 0, "outstanding and held at the limit");
    require(cov_third_blocked > 0, "third miss held back");
    for (int k = 0; k < 6; k++) require(cov_address[k] > 0, $sformatf("address fault kind %0d", k));
    for (int k = 0; k < 3; k++) require(cov_bare[k] > 0, $sformatf("bare kind %0d", k));
    require(cov_global_kept > 0, "global entry kept by an asid fence");
    require(cov_global_removed > 0, "global entry removed by a wide fence");
    require(cov_mru_kept > 0, "entry used last kept through a replacement");
    require(cov_ct_ontime > 0, "release on time");
    require(cov_ct_late > 0, "release after a late walk");
    require(cov_ct_shown_pending > 0, "release offered and not yet taken");
    require(cov_ct_port_blocked > 0, "release while the core port was blocked");
    require(cov_ct_collision > 0, "request held back by a release in the same cycle");
    require(cov_ct_release_next > 0, "request held back the cycle before a release");
    require(cov_ct_refetch > 0, "held release fetched again after a fence");
    require(cov_passed_over > 0, "response passed over by the merge");
    require(cov_release_after_pass[0] > 0, "release on time after a passed-over hit");
    require(cov_release_after_pass[1] > 0, "release on time after a passed-over held response");
    require(cov_ct_l2_hit > 0, "paced request answered by an l2 hit");
    require(cov_drain > 0, "fence drain");
    require(cov_drain_hit_at_fence > 0, "hit taken in the fence cycle counted by the drain");
    require(cov_drain_release > 0, "offered release counted by the drain");
    require(cov_drain_release_unshown > 0, "due release counted by the drain before it was offered");
    require(cov_hold_end[0] > 0, "discard hold ended in the release cycle of a release kept off the port");
    require(cov_hold_end[1] > 0, "discard hold ended in the release cycle of a release offered and not taken");
    require(cov_hold > 0, "discard hold");
    require(cov_fresh_accepted > 0, "fresh fill kept by a marked mshr");
    require(cov_fresh_discarded > 0, "fill from before the mark discarded");
    require(cov_aged_accepted > 0, "fresh fill kept after half the epoch range");
    require(cov_fault_record > 0, "walk fault record");
    require(cov_gmxr_kept_apart > 0, "entry with g-stage mxr kept from a request without it");
    require(cov_s1_before_bus_error > 0, "first-stage fault ahead of a bus error");
    require(cov_hit_reason[RS_FIRST_AD] > 0, "l1 hit re-sent for a first-stage update");
    require(cov_hit_reason[RS_GSTAGE_AD] > 0, "l1 hit re-sent for a g-stage update");
    require(cov_hit_reason[RS_GSTAGE_GPA] > 0, "l1 hit re-sent for a g-stage gpa");
    for (int k = RS_FIRST_AD; k <= RS_URETRY; k++) begin
      require(cov_rsp_reason[k] > 0, $sformatf("l2 response re-sent for reason %0d", k));
    end
    for (int st = 0; st < 2; st++) begin
      for (int store = 0; store < 2; store++) begin
        require(cov_final_ad[st][store] > 0, $sformatf("final private walk fault, stage %0d store %0d", st, store));
        require(cov_ad_fault_off[st][store] > 0, $sformatf("a/d fault with the enable off, stage %0d store %0d", st, store));
      end
    end
    require(cov_implw > 0, "implicit-write guest-page fault");
    require(cov_private_on_miss > 0, "private-on-miss request");
    require(cov_nru_same_cycle > 0, "hit and fill of one domain in one cycle with two unmarked entries");
    require(cov_hit_256t > 0, "hit on a 256 TiB entry");
    require(cov_gpa_high > 0, "guest-page fault with a gpa at or above 2^50");
    require(cov_detach_sent > 0, "request sent detached");
    require(cov_detach_rose > 0, "request waiting at its mark turned detached");
    require(cov_detach_grant_at_mark > 0, "request granted in the cycle of its mark sent detached");
    require(cov_detach_unfilled > 0, "translation taken by a detached mshr and not filled");
    require(cov_rsp_detach_unfilled > 0, "detached response taken and not filled");
  endfunction

  initial begin
    longint unsigned seed;
    int scale;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng_state = mix(seed ^ 64'h5eed) | 64'd1;
    $display("tb_l1tlb: L1_ENTRIES=%0d NDOMAINS=%0d seed=%0d", L1_ENTRIES, NDOMAINS, seed);
    set_knobs_quiet();
    set_quota_all(L1_ENTRIES);
    for (int t = 0; t < 256; t++) tag_live[t] = 0;
    req_driving = 0;
    req_current = '0;
    reset_countdown = 4;
    rst = 1'b1;
    s_req_valid = 1'b0;
    s_req = '0;
    s_req_bank = '0;
    s_req_set = '0;
    s_req_keygen = '0;
    m_rsp_ready = 1'b0;
    offer_drive = 1'b1;
    m_l2req_ready = '0;
    s_l2rsp_valid = 1'b0;
    s_l2rsp_mshr = 1'b0;
    s_l2rsp = '0;
    s_wake_valid = '0;
    s_wake_domain = '0;
    flush_fence_valid = 1'b0;
    flush_fence = '0;
    flush_domain_valid = 1'b0;
    flush_domains = '0;
    quota = '0;
    ct_enable = '0;
    ct_deadline = '0;
    for (int d = 0; d < NDOMAINS; d++) begin
      ct_en_value[d] = 0;
      ct_dl_value[d] = 0;
    end
    peer_release[0] = -1;
    peer_release[1] = -1;
    m_rsp_blocked = 1'b0;
    ct_peer_pending = '0;
    ct_peer_remain = '0;
    reset_model();
    build_pool();

    // a request waits at the port from the start of reset
    begin
      context_t c;
      c = context_of(`GCR_KIND_S, 0, 1, 0);
      c.s1mode = 0;
      req_q.push_back(make_req(c, 47'h1, `GCR_ACC_LOAD, `GCR_PRIV_S));
    end
    wait_idle();

    test_hits();
    test_misses();
    test_quota();
    test_replacement();
    test_recent_use();
    test_nru_same_cycle();
    test_fence_filter(96);
    test_domain_flush();
    test_stale_sweep();
    test_fresh_fill();
    test_retry();
    test_forced_walk();
    test_svadu_hits();
    test_svadu_unaccessed();
    test_svadu_responses();
    test_svadu_private();
    test_newest_fill();
    test_gmxr_history();
    test_napot();
    test_napot_recent_use();
    test_sv57_ranges();
    test_256t();
    test_gpa_64();
    test_detach();
    test_constant_time();
    test_release_after_pass();
    test_fence_progress();
    test_drain_match();
    test_permissions(1200);
    test_immediate(400);
    test_reset_traffic();
    test_random(40000 * scale);
    test_release_behind_shown();

    check_coverage();
    begin
      int kinds[5];
      foreach (outcome[id]) kinds[outcome[id]]++;
      $display("tb_l1tlb: requests %0d: immediate %0d hit %0d miss %0d forced %0d dropped by reset %0d",
               outcome.size(), kinds[OUT_IMMEDIATE], kinds[OUT_HIT], kinds[OUT_MISS], kinds[OUT_FORCED],
               kinds[OUT_NONE]);
      $display("tb_l1tlb: retries latched %0d waited %0d, forced from l2 %0d, replacements %0d",
               cov_retry_latched, cov_retry_waited, cov_forced_l2, cov_replace);
      $display("tb_l1tlb: 64 KiB hits %0d, fills over smaller entries %0d (64 KiB %0d), over equal %0d, over larger %0d (4 KiB over 64 KiB %0d), fences of another page %0d",
               cov_napot_hit, cov_replace_smaller, cov_napot_replace, cov_replace_equal, cov_replace_larger,
               cov_napot_over, cov_napot_fence_other);
      $display("tb_l1tlb: re-sent from hits %0d/%0d/%0d, from responses %0d/%0d/%0d/%0d/%0d, private on miss %0d, same-cycle marks %0d",
               cov_hit_reason[RS_FIRST_AD], cov_hit_reason[RS_GSTAGE_AD], cov_hit_reason[RS_GSTAGE_GPA],
               cov_rsp_reason[RS_FIRST_AD], cov_rsp_reason[RS_GSTAGE_AD], cov_rsp_reason[RS_GSTAGE_GPA],
               cov_rsp_reason[RS_ABIT], cov_rsp_reason[RS_URETRY], cov_private_on_miss, cov_nru_same_cycle);
    end
    $display("tb_l1tlb: releases on time %0d late %0d blocked %0d refetched %0d, offered and waiting %0d, held back %0d/%0d, drain %0d (hit at fence %0d, release offered %0d, not offered %0d), hold %0d (ended at a release not taken %0d/%0d), fault records %0d",
             cov_ct_ontime, cov_ct_late, cov_ct_port_blocked, cov_ct_refetch, cov_ct_shown_pending, cov_ct_collision,
             cov_ct_release_next, cov_drain, cov_drain_hit_at_fence, cov_drain_release, cov_drain_release_unshown,
             cov_hold, cov_hold_end[0], cov_hold_end[1], cov_fault_record);
    $display("tb_l1tlb: %0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
