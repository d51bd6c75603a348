`include "gcr_defs.vh"

// Hardware A/D updates of one walker on hand-built and random page tables. The memory
// responder keeps an exclusive monitor and can change a PTE, lose the monitor or fail an
// exclusive access on command. The reference walk below follows the translation algorithm
// with the update rules, and gives the result, every bus access in order and the memory
// after the walk.
module tb_walk_ad #(
  parameter int CASE_ID = 30
) (
  input  logic clk,
  input  int   seed,
  input  int   scale,
  input  int   only_case,
  input  logic start,
  output logic done,
  output int   errors
);

  localparam int NDOMAINS = 16;

  localparam int ST_OK = 0;
  localparam int ST_PF = 1;
  localparam int ST_GPF = 2;
  localparam int ST_AF = 3;
  localparam int KIND_S = 0;
  localparam int KIND_VS = 1;
  localparam int KIND_G = 2;
  localparam int V = 0, R = 1, W = 2, X = 3, U = 4, G = 5, A = 6, D = 7, N = 63;
  localparam int ACC_FETCH = 0, ACC_LOAD = 1, ACC_STORE = 2, ACC_HLVX = 3;
  localparam int PRIV_U = 0, PRIV_S = 1;

  // bus accesses
  localparam int OP_READ = 0;
  localparam int OP_XREAD = 1;
  localparam int OP_XWRITE = 2;

  // commands for an exclusive read: its response, and a change of the pte made just before
  localparam int XR_EXOKAY = 0, XR_OKAY = 1, XR_SLVERR = 2, XR_DECERR = 3;
  localparam int CHG_NONE = 0, CHG_GLOBAL = 1, CHG_INVALID = 2, CHG_POINTER = 3, CHG_USER = 4,
                 CHG_AD = 5, CHG_WRITE = 6;
  // and for an exclusive write: another store to the pte before it, or an error
  localparam int XW_OK = 0, XW_LOSE = 1, XW_SLVERR = 2, XW_DECERR = 3;

  // outcome of one update in the reference
  localparam int UPD_OK = 0, UPD_FAULT = 1, UPD_RETRY = 2;

  // checks of a pte that an update rereads
  localparam int CHK_FIRST = 0, CHK_GREAD = 1, CHK_GWRITE = 2, CHK_GFINAL = 3;

  localparam int SZ_4K = 0, SZ_64K = 1;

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

  // mode 0 is Bare, 1 is Sv39 (x4), 2 is Sv48 (x4), 3 is Sv57 (x4)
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

  typedef struct {
    ctx_t        c;
    logic [46:0] vpn;
    bit          gmxr;
    bit          ct;
    int          acc;
    int          priv;
    bit          sum;
    bit          mxr;
    bit          adue;
    bit          gadue;
    bit          private_walk;
    bit          detach;
  } req_t;

  typedef struct {
    int          kind;
    logic [55:0] addr;
    logic [63:0] data;
  } op_t;

  typedef op_t op_q[$];

  // ---------------------------------------------------------------------
  // dut: one walker, walk caches that always miss
  logic                      rst;
  logic                      s_walk_valid;
  logic                      s_walk_ready;
  logic [`GCR_WREQ_W-1:0]    s_walk_req;
  logic                      m_wres_valid;
  logic                      m_wres_ready;
  logic [`GCR_WRES_W-1:0]    m_wres;
  logic [`GCR_KIND_W-1:0]    ctx_kind;
  logic [`GCR_ASID_W-1:0]    ctx_asid;
  logic [`GCR_VMID_W-1:0]    ctx_vmid;
  logic [`GCR_DOM_W-1:0]     ctx_domain;
  logic [`GCR_LEVEL_W-1:0]   ctx_s1top;
  logic [`GCR_LEVEL_W-1:0]   ctx_gtop;
  logic                      ctx_gmxr;
  logic                      hold;
  logic                      fence_wait;
  logic                      ev_adwrite;
  logic                      ev_adretry;
  logic                      slook_valid;
  logic                      slook_rsp_valid;
  logic [`GCR_VPN_W-10:0]    slook_prefix;
  logic                      sins_valid;
  logic [`GCR_VPN_W-10:0]    sins_prefix;
  logic [`GCR_LEVEL_W-1:0]   sins_level;
  logic                      sins_global;
  logic                      sins_gmxr;
  logic [`GCR_PPN_W-1:0]     sins_ppn;
  logic                      glook_valid;
  logic                      glook_rsp_valid;
  logic [`GCR_VPN_W-10:0]    glook_prefix;
  logic                      gins_valid;
  logic [`GCR_VPN_W-10:0]    gins_prefix;
  logic [`GCR_LEVEL_W-1:0]   gins_level;
  logic                      gins_global;
  logic [`GCR_PPN_W-1:0]     gins_ppn;
  logic                      ar_valid;
  logic                      ar_ready;
  logic [`GCR_PA_W-1:0]      ar_addr;
  logic                      ar_lock;
  logic                      r_valid;
  logic                      r_ready;
  logic [63:0]               r_data;
  logic [1:0]                r_resp;
  logic                      aw_valid;
  logic                      aw_ready;
  logic [`GCR_PA_W-1:0]      aw_addr;
  logic [63:0]               aw_data;
  logic                      b_valid;
  logic                      b_ready;
  logic [1:0]                b_resp;
  logic                      fence_valid;
  logic [`GCR_FENCE_W-1:0]   fence;

  gcr_walk #(
    .NDOMAINS(NDOMAINS)
  ) u_dut (
    .clk              (clk),
    .rst              (rst),
    .s_walk_valid     (s_walk_valid),
    .s_walk_ready     (s_walk_ready),
    .s_walk_req       (s_walk_req),
    .m_wres_valid     (m_wres_valid),
    .m_wres_ready     (m_wres_ready),
    .m_wres           (m_wres),
    .m_ctx_kind       (ctx_kind),
    .m_ctx_asid       (ctx_asid),
    .m_ctx_vmid       (ctx_vmid),
    .m_ctx_domain     (ctx_domain),
    .m_ctx_s1top      (ctx_s1top),
    .m_ctx_gtop       (ctx_gtop),
    .m_ctx_gmxr       (ctx_gmxr),
    .m_hold           (hold),
    .m_fence_wait     (fence_wait),
    .m_ev_adwrite     (ev_adwrite),
    .m_ev_adretry     (ev_adretry),
    .m_slook_valid    (slook_valid),
    .m_slook_ready    (1'b1),
    .m_slook_prefix   (slook_prefix),
    .m_slook_rsp_valid(slook_rsp_valid),
    .m_slook_hit      (1'b0),
    .m_slook_level    (3'd0),
    .m_slook_global   (1'b0),
    .m_slook_gmxr     (1'b0),
    .m_slook_ppn      (44'h0),
    .m_sins_valid     (sins_valid),
    .m_sins_ready     (1'b1),
    .m_sins_prefix    (sins_prefix),
    .m_sins_level     (sins_level),
    .m_sins_global    (sins_global),
    .m_sins_gmxr      (sins_gmxr),
    .m_sins_ppn       (sins_ppn),
    .m_glook_valid    (glook_valid),
    .m_glook_ready    (1'b1),
    .m_glook_prefix   (glook_prefix),
    .m_glook_rsp_valid(glook_rsp_valid),
    .m_glook_hit      (1'b0),
    .m_glook_level    (3'd0),
    .m_glook_ppn      (44'h0),
    .m_gins_valid     (gins_valid),
    .m_gins_ready     (1'b1),
    .m_gins_prefix    (gins_prefix),
    .m_gins_level     (gins_level),
    .m_gins_global    (gins_global),
    .m_gins_ppn       (gins_ppn),
    .m_ar_valid       (ar_valid),
    .m_ar_ready       (ar_ready),
    .m_ar_addr        (ar_addr),
    .m_ar_lock        (ar_lock),
    .m_r_valid        (r_valid),
    .m_r_ready        (r_ready),
    .m_r_data         (r_data),
    .m_r_resp         (r_resp),
    .m_aw_valid       (aw_valid),
    .m_aw_ready       (aw_ready),
    .m_aw_addr        (aw_addr),
    .m_aw_data        (aw_data),
    .m_b_valid        (b_valid),
    .m_b_ready        (b_ready),
    .m_b_resp         (b_resp),
    .flush_fence_valid(fence_valid),
    .flush_fence      (fence)
  );

  string test_name;
  longint cycle;
  int cov_retry;
  int cov_writes;

  function automatic void fail(string what);
    errors++;
    $error("update case %0d %s: %s", CASE_ID, test_name, what);
  endfunction

  function automatic string res_text(res_t r);
    return $sformatf({"st=%0d ppn=%011h size=%0d s1size=%0d s1perm=%07b gperm=%06b gpage=%010h impl=%0d ",
                      "s1v=%0d implw=%0d abit=%0d uretry=%0d"}, r.status, r.ppn, r.size, r.s1size, r.s1perm,
                     r.gperm, r.gpage, r.implicit, r.s1valid, r.implw, r.abit, r.uretry);
  endfunction

  function automatic string ops_text(op_q q);
    string s = "";
    string name[3] = '{"rd", "xrd", "xwr"};
    foreach (q[k]) begin
      s = {s, $sformatf(" %s %014h", name[q[k].kind], q[k].addr)};
      if (q[k].kind == OP_XWRITE) s = {s, $sformatf("=%016h", q[k].data)};
    end
    return s;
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
  // memory, page allocation and table builders
  logic [63:0] mem[longint unsigned];
  logic [43:0] next_page;
  logic [43:0] next_gpage;
  logic [43:0] g2s[logic [43:0]];
  // g-stage flags of the table pages that new_table makes
  logic [7:0]  table_gflags;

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

  function automatic longint unsigned index_of(logic [58:0] page, int level, bit top, bit gstage);
    longint unsigned mask = (top && gstage) ? 64'h7ff : 64'h1ff;
    return (page >> (9 * level)) & mask;
  endfunction

  // levels of a mode; a kind-G walk under a bare g mode walks as Sv39x4
  function automatic int levels_of(int mode);
    return mode <= 1 ? 3 : mode + 2;
  endfunction

  // g-stage slot of a guest page at a level, pointers made on the way
  function automatic logic [55:0] g_slot(ctx_t c, logic [46:0] gpage, int level);
    int levels = levels_of(c.gmode);
    logic [55:0] tbl = {c.groot[43:2], 2'b00, 12'h000};
    logic [55:0] slot;
    logic [63:0] e;
    for (int l = levels - 1; l > level; l--) begin
      slot = tbl + 56'(index_of(59'(gpage), l, l == levels - 1, 1) * 8);
      e = rd(slot);
      if (!e[V]) begin
        e = pte(alloc(1), 8'h01);
        mem[slot>>3] = e;
      end
      tbl = {e[53:10], 12'h000};
    end
    return tbl + 56'(index_of(59'(gpage), level, level == levels - 1, 1) * 8);
  endfunction

  function automatic logic [55:0] g_map(ctx_t c, logic [46:0] gpage, logic [43:0] spage, logic [7:0] flags);
    logic [55:0] slot = g_slot(c, gpage, 0);
    mem[slot>>3] = pte(spage, flags);
    return slot;
  endfunction

  function automatic bit two_stage(ctx_t c);
    return c.kind == KIND_VS && c.gmode != 0;
  endfunction

  // a first-stage table page: a system page, or a guest page behind a 4 KiB g leaf
  function automatic logic [43:0] new_table(ctx_t c);
    logic [43:0] gp;
    if (!two_stage(c)) return alloc(1);
    gp = next_gpage;
    next_gpage += 1;
    g2s[gp] = alloc(1);
    void'(g_map(c, gp, g2s[gp], table_gflags));
    return gp;
  endfunction

  function automatic logic [55:0] s1_sys(ctx_t c, logic [55:0] a);
    if (!two_stage(c)) return a;
    return {g2s[a[55:12]], a[11:0]};
  endfunction

  // first-stage map with a leaf at the given level; returns the leaf slot (guest address)
  function automatic logic [55:0] s1_map(ctx_t c, logic [46:0] vpn, int level, logic [63:0] leaf);
    int levels = levels_of(c.s1mode);
    logic [55:0] tbl = {c.s1root, 12'h000};
    logic [55:0] slot;
    logic [63:0] e;
    for (int l = levels - 1; l > level; l--) begin
      slot = tbl + 56'(vpn[9*l+:9]) * 8;
      e = rd(s1_sys(c, slot));
      if (!e[V]) begin
        e = pte(new_table(c), 8'h01);
        mem[s1_sys(c, slot)>>3] = e;
      end
      tbl = {e[53:10], 12'h000};
    end
    slot = tbl + 56'(vpn[9*level+:9]) * 8;
    mem[s1_sys(c, slot)>>3] = leaf;
    return slot;
  endfunction

  function automatic ctx_t make_ctx(int kind, int s1mode, int gmode);
    ctx_t c;
    c.kind = kind;
    c.dom = 3;
    c.asid = 16'h0042;
    c.vmid = 14'h0011;
    c.s1mode = kind == KIND_G ? 0 : s1mode;
    c.gmode = kind == KIND_S ? 0 : gmode;
    c.groot = (alloc(8) + 44'd3) & ~44'd3;
    c.s1root = '0;
    if (kind != KIND_G) c.s1root = new_table(c);
    return c;
  endfunction

  // ---------------------------------------------------------------------
  // commands to the responder, shared with the reference by position
  int xr_mode[8];
  int xr_change[8];
  int xw_mode[8];

  function automatic void clear_commands();
    for (int k = 0; k < 8; k++) begin
      xr_mode[k] = XR_EXOKAY;
      xr_change[k] = CHG_NONE;
      xw_mode[k] = XW_OK;
    end
  endfunction

  function automatic logic [63:0] change_pte(int how, logic [63:0] e);
    case (how)
      CHG_GLOBAL: e[G] = !e[G];
      CHG_INVALID: e[V] = 0;
      CHG_POINTER: begin
        e[R] = 0;
        e[W] = 0;
        e[X] = 0;
        e[A] = 0;
        e[D] = 0;
        e[U] = 0;
      end
      CHG_USER: e[U] = !e[U];
      CHG_AD: begin
        e[A] = 1;
        e[D] = 1;
      end
      CHG_WRITE: e[W] = !e[W] && e[R];
      default: ;
    endcase
    return e;
  endfunction

  // ---------------------------------------------------------------------
  // reference
  logic [63:0] mmem[longint unsigned];
  op_q         m_ops;
  int          m_xr;
  int          m_xw;
  int          m_writes;
  int          m_retries;
  int          m_reads;
  logic [55:0] m_last;

  function automatic logic [63:0] m_mem(logic [55:0] a);
    return mmem.exists(a >> 3) ? mmem[a>>3] : 64'h0;
  endfunction

  function automatic logic [63:0] m_read(logic [55:0] a);
    op_t o;
    o.kind = OP_READ;
    o.addr = a;
    o.data = '0;
    m_ops.push_back(o);
    m_reads++;
    m_last = a;
    return m_mem(a);
  endfunction

  function automatic bit malformed(logic [63:0] e);
    return !e[V] || (e[W] && !e[R]) || e[60:54] != 0 || e[62:61] != 0;
  endfunction

  function automatic bit leaf_form_bad(logic [63:0] e, int level);
    logic [43:0] mask = (44'(1) << (9 * level)) - 1;
    if (e[N] && (level != 0 || e[13:10] != 4'b1000)) return 1;
    return (e[53:10] & mask) != 0;
  endfunction

  function automatic bit is_leaf(logic [63:0] e);
    return e[R] || e[X];
  endfunction

  // first stage: privilege, SUM, MXR and the access type; A and D apart
  function automatic bit s1_allows(req_t q, logic [63:0] e);
    bit user_ok;
    bit rwx;
    if (q.priv == PRIV_U) user_ok = e[U];
    else user_ok = !e[U] || (q.sum && q.acc != ACC_FETCH);
    case (q.acc)
      ACC_FETCH: rwx = e[X];
      ACC_LOAD: rwx = e[R] || (q.mxr && e[X]);
      ACC_HLVX: rwx = e[X];
      default: rwx = e[W];
    endcase
    return user_ok && rwx;
  endfunction

  // g stage: every access as a user access, G-stage MXR
  function automatic bit g_allows(req_t q, logic [63:0] e);
    bit rwx;
    case (q.acc)
      ACC_FETCH: rwx = e[X];
      ACC_LOAD: rwx = e[R] || (q.gmxr && e[X]);
      ACC_HLVX: rwx = e[X];
      default: rwx = e[W];
    endcase
    return e[U] && rwx;
  endfunction

  function automatic bit ad_missing(req_t q, logic [63:0] e);
    return !e[A] || (q.acc == ACC_STORE && !e[D]);
  endfunction

  function automatic bit recheck(req_t q, logic [63:0] e, int what, int level);
    if (malformed(e) || !is_leaf(e) || leaf_form_bad(e, level)) return 0;
    case (what)
      CHK_FIRST: return s1_allows(q, e);
      CHK_GREAD: return e[U] && (e[R] || (e[X] && q.gmxr));
      CHK_GWRITE: return e[U] && e[W];
      default: return g_allows(q, e);
    endcase
  endfunction

  // one update: exclusive read, recheck of a changed value, exclusive write, one repeat
  function automatic int m_update(req_t q, logic [55:0] a, inout logic [63:0] value, input logic [63:0] set,
                                  input int what, input int level);
    bit changed = 0;
    bit lost = 0;
    logic [63:0] now;
    op_t o;
    int k;
    forever begin
      k = m_xr++;
      o.kind = OP_XREAD;
      o.addr = a;
      o.data = '0;
      m_ops.push_back(o);
      if (xr_change[k] != CHG_NONE) mmem[a>>3] = change_pte(xr_change[k], m_mem(a));
      if (xr_mode[k] != XR_EXOKAY) return UPD_FAULT;
      now = m_mem(a);
      if (now != value) begin
        m_retries++;
        if (changed || !recheck(q, now, what, level)) return UPD_RETRY;
        changed = 1;
        value = now;
      end
      k = m_xw++;
      o.kind = OP_XWRITE;
      o.data = value | set;
      m_ops.push_back(o);
      if (xw_mode[k] == XW_SLVERR || xw_mode[k] == XW_DECERR) return UPD_FAULT;
      if (xw_mode[k] == XW_LOSE) begin
        m_retries++;
        if (lost) return UPD_RETRY;
        lost = 1;
        continue;
      end
      value = value | set;
      mmem[a>>3] = value;
      m_writes++;
      return UPD_OK;
    end
  endfunction

  function automatic logic [63:0] bit_of(int b);
    return 64'(1) << b;
  endfunction

  // g stage of one gpa. final: the gpa of the access, else the address of a first-stage pte.
  // gleaf/gleaf_addr/glevel: the leaf as used. status ST_* or -1 for a retry
  function automatic int m_g(req_t q, logic [58:0] gpa, bit final_gpa, bit s1_pass, output logic [55:0] spa,
                             output int gsize, output logic [63:0] gleaf, output logic [55:0] gleaf_addr,
                             output int glevel, output bit abit);
    ctx_t c = q.c;
    int levels = levels_of(c.gmode);
    int width = 14 + 9 * levels_of(c.gmode);
    logic [55:0] tbl;
    logic [55:0] slot;
    logic [63:0] e;
    logic [43:0] mask;
    int outcome;
    spa = '0;
    gsize = SZ_4K;
    gleaf = '0;
    gleaf_addr = '0;
    glevel = 0;
    abit = 0;
    if ((gpa >> width) != 0) return ST_GPF;
    tbl = {c.groot[43:2], 2'b00, 12'h000};
    for (int l = levels - 1; l >= 0; l--) begin
      slot = tbl + 56'(index_of(59'(gpa[58:12]), l, l == levels - 1, 1) * 8);
      e = m_read(slot);
      if (malformed(e)) return ST_GPF;
      if (!is_leaf(e)) begin
        if (e[A] || e[D] || e[U] || e[N] || l == 0) return ST_GPF;
        tbl = {e[53:10], 12'h000};
        continue;
      end
      if (leaf_form_bad(e, l) || !e[U]) return ST_GPF;
      if (!final_gpa) begin
        if (!(e[R] || (e[X] && q.gmxr))) return ST_GPF;
        if (!e[A]) begin
          if (!(q.private_walk && q.gadue)) begin
            abit = 1;
            return ST_GPF;
          end
          outcome = m_update(q, slot, e, bit_of(A), CHK_GREAD, l);
          if (outcome == UPD_FAULT) return ST_AF;
          if (outcome == UPD_RETRY) return -1;
        end
      end else if (q.private_walk && q.gadue && s1_pass && g_allows(q, e) && ad_missing(q, e)) begin
        outcome = m_update(q, slot, e, bit_of(A) | (q.acc == ACC_STORE ? bit_of(D) : 0), CHK_GFINAL, l);
        if (outcome == UPD_FAULT) return ST_AF;
        if (outcome == UPD_RETRY) return -1;
      end
      mask = e[N] ? 44'hf : (44'(1) << (9 * l)) - 1;
      spa = {(e[53:10] & ~mask) | (44'(gpa[58:12]) & mask), gpa[11:0]};
      gsize = e[N] ? SZ_64K : (l == 0 ? SZ_4K : l + 1);
      gleaf = e;
      gleaf_addr = slot;
      glevel = l;
      return ST_OK;
    end
    return ST_GPF;
  endfunction

  function automatic res_t retry_result();
    res_t r = '0;
    r.uretry = 1;
    return r;
  endfunction

  function automatic res_t m_walk_body(req_t q);
    ctx_t c = q.c;
    res_t r = '0;
    int levels = levels_of(c.s1mode);
    logic [55:0] tbl;
    logic [55:0] slot;
    logic [55:0] spa;
    logic [55:0] gslot;
    logic [63:0] e;
    logic [63:0] gleaf;
    logic [43:0] mask;
    logic [43:0] page;
    int gsize;
    int glevel;
    int s1size;
    int st;
    int outcome;
    bit abit;
    bit global_path = 0;
    bit s1_pass;
    if (c.kind == KIND_G) begin
      st = m_g(q, {q.vpn, 12'h000}, 1, 1, spa, gsize, gleaf, gslot, glevel, abit);
      if (st < 0) return retry_result();
      r.status = 2'(st);
      if (st == ST_GPF) r.gpage = q.vpn;
      if (st == ST_OK) begin
        r.ppn = spa[55:12];
        r.size = 3'(gsize);
        r.s1size = 3'(gsize);
        r.gperm = {gleaf[D], gleaf[A], gleaf[U], gleaf[X], gleaf[W], gleaf[R]};
        r.gpage = q.vpn;
      end
      return r;
    end
    tbl = {c.s1root, 12'h000};
    for (int l = levels - 1; l >= 0; l--) begin
      slot = tbl + 56'(q.vpn[9*l+:9]) * 8;
      spa = slot;
      if (two_stage(c)) begin
        st = m_g(q, 59'(slot), 0, 0, spa, gsize, gleaf, gslot, glevel, abit);
        if (st < 0) return retry_result();
        if (st != ST_OK) begin
          r.status = 2'(st);
          if (st == ST_GPF) begin
            r.gpage = 47'(slot[55:12]);
            r.ppn = 44'(slot[11:0]);
            r.implicit = 1;
            r.abit = abit;
          end
          return r;
        end
      end
      e = m_read(spa);
      if (malformed(e)) begin
        r.status = ST_PF;
        return r;
      end
      if (!is_leaf(e)) begin
        if (e[A] || e[D] || e[U] || e[N] || l == 0) begin
          r.status = ST_PF;
          return r;
        end
        global_path |= e[G];
        tbl = {e[53:10], 12'h000};
        continue;
      end
      if (leaf_form_bad(e, l)) begin
        r.status = ST_PF;
        return r;
      end
      if (q.private_walk && q.adue && s1_allows(q, e) && ad_missing(q, e)) begin
        if (two_stage(c)) begin
          // the implicit write of the leaf needs w and d in the g-stage leaf of its page
          if (!gleaf[W] || (!gleaf[D] && !q.gadue)) begin
            r.status = ST_GPF;
            r.gpage = 47'(slot[55:12]);
            r.ppn = 44'(slot[11:0]);
            r.implicit = 1;
            r.implw = 1;
            return r;
          end
          if (!gleaf[D]) begin
            outcome = m_update(q, gslot, gleaf, bit_of(D), CHK_GWRITE, glevel);
            if (outcome == UPD_FAULT) begin
              r.status = ST_AF;
              return r;
            end
            if (outcome == UPD_RETRY) return retry_result();
          end
        end
        outcome = m_update(q, spa, e, bit_of(A) | (q.acc == ACC_STORE ? bit_of(D) : 0), CHK_FIRST, l);
        if (outcome == UPD_FAULT) begin
          r.status = ST_AF;
          return r;
        end
        if (outcome == UPD_RETRY) return retry_result();
      end
      s1_pass = s1_allows(q, e) && !ad_missing(q, e);
      mask = e[N] ? 44'hf : (44'(1) << (9 * l)) - 1;
      page = (e[53:10] & ~mask) | (44'(q.vpn) & mask);
      s1size = e[N] ? SZ_64K : (l == 0 ? SZ_4K : l + 1);
      r.s1perm = {e[D], e[A], e[G] | global_path, e[U], e[X], e[W], e[R]};
      r.s1size = 3'(s1size);
      r.s1valid = 1;
      if (c.kind == KIND_S) begin
        r.ppn = page;
        r.size = 3'(s1size);
        return r;
      end
      if (!two_stage(c) || !e[A]) begin
        // a bare g stage grants all; a clear a bit ends the walk at the vs leaf
        r.ppn = page;
        r.size = 3'(s1size);
        r.gperm = two_stage(c) ? 6'b000000 : 6'b111111;
        r.gpage = 47'(page);
        return r;
      end
      st = m_g(q, 59'({page, 12'h000}), 1, s1_pass, spa, gsize, gleaf, gslot, glevel, abit);
      if (st < 0) return retry_result();
      r.status = 2'(st);
      if (st == ST_GPF) r.gpage = 47'(page);
      if (st == ST_OK) begin
        r.ppn = spa[55:12];
        r.size = 3'(gsize < s1size ? gsize : s1size);
        if (e[N] && r.size == SZ_4K) r.s1size = SZ_4K;
        r.gperm = {gleaf[D], gleaf[A], gleaf[U], gleaf[X], gleaf[W], gleaf[R]};
        r.gpage = 47'(page);
      end
      return r;
    end
    r.status = ST_PF;
    return r;
  endfunction

  function automatic int full_count(ctx_t c);
    int s1 = levels_of(c.s1mode);
    int g = levels_of(c.gmode);
    if (c.kind == KIND_G) return g;
    if (!two_stage(c)) return s1;
    return s1 * (g + 1) + g;
  endfunction

  // the whole walk: result, accesses with the padding of a constant-time walk, and memory
  function automatic res_t m_walk(req_t q);
    res_t r;
    op_t o;
    mmem = mem;
    m_ops.delete();
    m_xr = 0;
    m_xw = 0;
    m_writes = 0;
    m_retries = 0;
    m_reads = 0;
    m_last = (two_stage(q.c) || q.c.kind == KIND_G) ? {q.c.groot[43:2], 14'h0000} : {q.c.s1root, 12'h000};
    r = m_walk_body(q);
    if (q.ct) begin
      o.kind = OP_READ;
      o.addr = m_last;
      o.data = '0;
      while (m_reads < full_count(q.c)) begin
        m_ops.push_back(o);
        m_reads++;
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------
  // responder: one access at a time, with an exclusive monitor
  op_q         seen;
  int          lat_r;
  int          lat_b;
  int          ar_permille;
  int          aw_permille;
  int          xr_count;
  int          xw_count;
  int          adwrites;
  int          adretries;
  int          inserts;
  bit          got_detach;
  bit          read_out;
  bit          read_lock;
  logic [55:0] read_addr;
  int          read_due;
  bit          write_out;
  logic [55:0] write_addr;
  logic [63:0] write_data;
  int          write_due;
  bit          monitor_valid;
  logic [55:0] monitor_addr;
  bit          hold_b;
  bit          slook_out;
  bit          glook_out;

  always @(posedge clk) begin
    cycle++;
    slook_rsp_valid <= slook_valid && !rst;
    glook_rsp_valid <= glook_valid && !rst;
    if (rst) begin
      read_out = 0;
      write_out = 0;
      r_valid <= 0;
      b_valid <= 0;
      monitor_valid = 0;
    end else begin
      if (ev_adwrite) adwrites++;
      if (ev_adretry) adretries++;
      if (sins_valid || gins_valid) inserts++;

      // read address
      if (ar_valid && ar_ready) begin
        op_t o;
        if (read_out || write_out) fail("a second access while one is outstanding");
        o.kind = ar_lock ? OP_XREAD : OP_READ;
        o.addr = ar_addr;
        o.data = '0;
        seen.push_back(o);
        read_out = 1;
        read_lock = ar_lock;
        read_addr = ar_addr;
        read_due = lat_r;
      end

      // read data, decided when it is sent
      if (r_valid && r_ready) begin
        r_valid <= 0;
        read_out = 0;
      end else if (read_out && !r_valid && read_due-- <= 0) begin
        logic [1:0] resp;
        int k;
        resp = `GCR_RESP_OKAY;
        if (read_lock) begin
          k = xr_count++;
          if (k >= 8) k = 7;
          if (xr_change[k] != CHG_NONE) mem[read_addr>>3] = change_pte(xr_change[k], rd(read_addr));
          case (xr_mode[k])
            XR_OKAY: resp = `GCR_RESP_OKAY;
            XR_SLVERR: resp = `GCR_RESP_SLVERR;
            XR_DECERR: resp = `GCR_RESP_DECERR;
            default: begin
              resp = `GCR_RESP_EXOKAY;
              monitor_valid = 1;
              monitor_addr = read_addr;
            end
          endcase
        end else if (chance(300)) begin
          resp = `GCR_RESP_EXOKAY;
        end
        r_valid <= 1;
        r_data <= rd(read_addr);
        r_resp <= resp;
      end

      // write address and data
      if (aw_valid && aw_ready) begin
        op_t o;
        if (read_out || write_out) fail("a write while an access is outstanding");
        o.kind = OP_XWRITE;
        o.addr = aw_addr;
        o.data = aw_data;
        seen.push_back(o);
        write_out = 1;
        write_addr = aw_addr;
        write_data = aw_data;
        write_due = lat_b;
      end

      // write response
      if (b_valid && b_ready) begin
        b_valid <= 0;
        write_out = 0;
      end else if (write_out && !b_valid && !hold_b && write_due-- <= 0) begin
        int k;
        logic [1:0] resp;
        k = xw_count++;
        if (k >= 8) k = 7;
        if (xw_mode[k] == XW_LOSE) monitor_valid = 0;
        if (xw_mode[k] == XW_SLVERR) resp = `GCR_RESP_SLVERR;
        else if (xw_mode[k] == XW_DECERR) resp = `GCR_RESP_DECERR;
        else if (monitor_valid && monitor_addr == write_addr) resp = `GCR_RESP_EXOKAY;
        else resp = `GCR_RESP_OKAY;
        if (resp == `GCR_RESP_EXOKAY) mem[write_addr>>3] = write_data;
        monitor_valid = 0;
        b_valid <= 1;
        b_resp <= resp;
      end
    end
    ar_ready <= chance(ar_permille);
    aw_ready <= chance(aw_permille);
  end

  // ---------------------------------------------------------------------
  // drivers
  function automatic logic [`GCR_WREQ_W-1:0] pack(req_t q);
    logic [`GCR_WREQ_W-1:0] w = '0;
    logic [`GCR_PACC_W-1:0] p = '0;
    logic [3:0] mode_code[4] = '{`GCR_MODE_BARE, `GCR_MODE_SV39, `GCR_MODE_SV48, `GCR_MODE_SV57};
    w[`GCR_CTX_VPN] = q.vpn;
    w[`GCR_CTX_KIND] = 2'(q.c.kind);
    w[`GCR_CTX_ASID] = q.c.asid;
    w[`GCR_CTX_VMID] = q.c.vmid;
    w[`GCR_CTX_DOM] = 4'(q.c.dom);
    w[`GCR_CTX_GMXR] = q.gmxr;
    w[`GCR_CTX_S1MODE] = mode_code[q.c.s1mode];
    w[`GCR_CTX_S1PPN] = q.c.s1root;
    w[`GCR_CTX_GMODE] = mode_code[q.c.gmode];
    w[`GCR_CTX_GPPN] = q.c.groot;
    w[`GCR_WREQ_CT] = q.ct;
    w[`GCR_WREQ_BANK] = 2'd1;
    w[`GCR_WREQ_ENTRY] = 3'd5;
    p[`GCR_PACC_ACC] = 2'(q.acc);
    p[`GCR_PACC_PRIV] = 2'(q.priv);
    p[`GCR_PACC_SUM] = q.sum;
    p[`GCR_PACC_MXR] = q.mxr;
    p[`GCR_PACC_ADUE] = q.adue;
    p[`GCR_PACC_GADUE] = q.gadue;
    p[`GCR_PACC_PRIVATE] = q.private_walk;
    p[`GCR_PACC_DETACH] = q.detach;
    w[`GCR_WREQ_PACC] = p;
    return w;
  endfunction

  task automatic reset_dut();
    @(posedge clk);
    rst <= 1;
    s_walk_valid <= 0;
    fence_valid <= 0;
    m_wres_ready <= 1;
    repeat (3) @(posedge clk);
    rst <= 0;
    @(posedge clk);
  endtask

  task automatic new_test(string name);
    test_name = name;
    reset_dut();
    mem.delete();
    g2s.delete();
    next_page = 44'h80000;
    next_gpage = 44'h23400;
    table_gflags = 8'hdf;
    clear_commands();
    lat_r = 2;
    lat_b = 2;
  endtask

  task automatic run(req_t q, output res_t got);
    int waited = 0;
    seen.delete();
    xr_count = 0;
    xw_count = 0;
    adwrites = 0;
    adretries = 0;
    inserts = 0;
    s_walk_req <= pack(q);
    s_walk_valid <= 1;
    do @(posedge clk); while (!s_walk_ready);
    s_walk_valid <= 0;
    while (!m_wres_valid || !m_wres_ready) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail("no result");
        got = '0;
        return;
      end
    end
    got = m_wres[`GCR_WRES_XRES];
    got_detach = m_wres[`GCR_WRES_DETACH];
    if (m_wres[`GCR_WRES_BANK] != 2'd1 || m_wres[`GCR_WRES_ENTRY] != 3'd5) fail("bank or entry of the result");
    @(posedge clk);
    @(posedge clk);
  endtask

  function automatic bit same_memory();
    if (mem.num() != mmem.num()) return 0;
    foreach (mem[a]) if (!mmem.exists(a) || mmem[a] !== mem[a]) return 0;
    return 1;
  endfunction

  function automatic bit same_ops(op_q a, op_q b);
    if (a.size() != b.size()) return 0;
    foreach (a[k]) if (a[k].kind != b[k].kind || a[k].addr !== b[k].addr || a[k].data !== b[k].data) return 0;
    return 1;
  endfunction

  // a walk checked against the reference: result, every access, events and memory
  task automatic check(req_t q, string what, output res_t got);
    res_t expected;
    logic [63:0] saved[longint unsigned];
    saved = mem;
    expected = m_walk(q);
    mem = saved;
    run(q, got);
    if (got !== expected)
      fail($sformatf("%s vpn %010h\n  got      %s\n  expected %s", what, q.vpn, res_text(got), res_text(expected)));
    if (seen.size() != m_ops.size()) begin
      fail($sformatf("%s: accesses%s\n  expected%s", what, ops_text(seen), ops_text(m_ops)));
    end else begin
      foreach (seen[k]) begin
        if (seen[k].kind != m_ops[k].kind || seen[k].addr !== m_ops[k].addr || seen[k].data !== m_ops[k].data) begin
          fail($sformatf("%s: access %0d\n  got     %s\n  expected%s", what, k, ops_text(seen), ops_text(m_ops)));
          break;
        end
      end
    end
    if (!same_memory()) fail($sformatf("%s: memory after the walk differs from the reference", what));
    if (adwrites != m_writes || adretries != m_retries)
      fail($sformatf("%s: %0d write and %0d retry events, expected %0d and %0d", what, adwrites, adretries,
                     m_writes, m_retries));
  endtask

  // ---------------------------------------------------------------------
  // requests
  function automatic req_t make_req(ctx_t c, logic [46:0] vpn, int acc, bit adue, bit gadue);
    req_t q;
    q.c = c;
    q.vpn = vpn;
    q.gmxr = 0;
    q.ct = 0;
    q.acc = acc;
    q.priv = PRIV_S;
    q.sum = 0;
    q.mxr = 0;
    q.adue = adue;
    q.gadue = gadue;
    q.private_walk = 1;
    q.detach = 0;
    return q;
  endfunction

  function automatic logic [46:0] vpn_of(ctx_t c, int i3, int i2, int i1, int i0);
    logic [46:0] v = 47'({2'b0, 9'(i3), 9'(i2), 9'(i1), 9'(i0)});
    if (c.kind == KIND_G) return c.gmode >= 2 ? v : {18'b0, v[28:0]};
    if (c.s1mode == 1) return {20'b0, v[26:0]};
    return v;
  endfunction

  // the same with a level-4 index, for Sv57 and Sv57x4
  function automatic logic [46:0] vpn_of5(int i4, int i3, int i2, int i1, int i0);
    return {11'(i4), 9'(i3), 9'(i2), 9'(i1), 9'(i0)};
  endfunction

  // a page mapped at level 0: data leaf flags, and the g-stage flags of the data page
  function automatic logic [55:0] map_leaf(ctx_t c, logic [46:0] vpn, logic [7:0] flags, logic [7:0] gflags,
                                           output logic [55:0] gdata_slot);
    logic [43:0] gp;
    logic [55:0] slot;
    gdata_slot = '0;
    if (c.kind == KIND_G) return g_map(c, vpn, alloc(1), flags);
    if (!two_stage(c)) return s1_map(c, vpn, 0, pte(alloc(1), flags));
    gp = next_gpage;
    next_gpage += 1;
    gdata_slot = g_map(c, gp, alloc(1), gflags);
    slot = s1_map(c, vpn, 0, pte(gp, flags));
    return s1_sys(c, slot);
  endfunction

  // g-stage leaf slot of the page that holds the first-stage pte of a level
  function automatic logic [55:0] table_gleaf(ctx_t c, logic [46:0] vpn, int level);
    int levels = levels_of(c.s1mode);
    logic [55:0] tbl = {c.s1root, 12'h000};
    for (int l = levels - 1; l > level; l--) tbl = {rd(s1_sys(c, tbl + 56'(vpn[9*l+:9]) * 8)) >> 10, 12'h000};
    return g_slot(c, 47'(tbl[55:12]), 0);
  endfunction

  function automatic int count_ops(op_q q, int kind);
    int n = 0;
    foreach (q[k]) n += q[k].kind == kind;
    return n;
  endfunction

  // ---------------------------------------------------------------------
  // directed cases
  res_t r;

  task automatic expect_ops(int xreads, int xwrites, string what);
    if (count_ops(seen, OP_XREAD) != xreads || count_ops(seen, OP_XWRITE) != xwrites)
      fail($sformatf("%s: %0d exclusive reads and %0d writes, expected %0d and %0d%s", what,
                     count_ops(seen, OP_XREAD), count_ops(seen, OP_XWRITE), xreads, xwrites, ops_text(seen)));
  endtask

  // first-stage leaf of kind S and of kind VS over a bare g stage: a, and d on a store
  task automatic t_first_stage();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] unused;
    logic [63:0] after;
    for (int kind = 0; kind < 2; kind++) begin
      for (int s1mode = 1; s1mode <= 2; s1mode++) begin
        for (int acc = 0; acc < 3; acc++) begin
          for (int flags = 0; flags < 3; flags++) begin
            new_test($sformatf("first-stage leaf, kind %0d, mode %0d, access %0d, flags %0d", kind, s1mode, acc,
                               flags));
            c = make_ctx(kind, s1mode, 0);
            vpn = vpn_of(c, 1, 2, 3, 4);
            // a clear, d clear, both set
            leaf = map_leaf(c, vpn, flags == 0 ? 8'h0f : (flags == 1 ? 8'h4f : 8'hcf), 8'hdf, unused);
            q = make_req(c, vpn, acc, 1, 0);
            check(q, "update", r);
            after = rd(leaf);
            if (flags == 0 || (flags == 1 && acc == ACC_STORE)) begin
              expect_ops(1, 1, "update");
              if (!after[A] || after[D] != (acc == ACC_STORE))
                fail($sformatf("leaf after the update %016h", after));
            end else begin
              expect_ops(0, 0, "no update");
            end
            if (r.status != ST_OK || !r.s1perm[5]) fail("leaf not returned with a set");
            // the same walk again needs nothing
            check(q, "again", r);
            expect_ops(0, 0, "again");
          end
        end
      end
    end
  endtask

  // two-stage walks: g leaves of the table pages, the vs leaf, the final g leaf
  task automatic t_two_stage();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] gdata;
    logic [55:0] gtable;
    for (int gmode = 1; gmode <= 2; gmode++) begin
      for (int acc = 0; acc < 3; acc++) begin
        // table pages and data page with a clear, vs leaf with a and d clear
        new_test($sformatf("two-stage, every leaf clear, gmode %0d, access %0d", gmode, acc));
        table_gflags = 8'h1f;
        c = make_ctx(KIND_VS, 1, gmode);
        vpn = vpn_of(c, 0, 2, 3, 4);
        leaf = map_leaf(c, vpn, 8'h1f, 8'h1f, gdata);
        q = make_req(c, vpn, acc, 1, 1);
        q.priv = PRIV_U;
        // a constant-time walk reads as many times as ever, the exclusive pairs on top
        q.ct = acc == ACC_LOAD;
        check(q, "all updates", r);
        // three table-page g leaves (one holds the leaf table, and gets d for the leaf write),
        // the vs leaf and the final g leaf
        expect_ops(6, 6, "all updates");
        if (r.status != ST_OK || !r.gperm[4] || !r.s1perm[5]) fail($sformatf("all updates: %s", res_text(r)));
        check(q, "again", r);
        expect_ops(0, 0, "again");

        // a table-page g leaf with a clear and gadue 0: guest-page fault with the a flag
        new_test($sformatf("two-stage, implicit a without gadue, gmode %0d, access %0d", gmode, acc));
        table_gflags = 8'h9f;
        c = make_ctx(KIND_VS, 1, gmode);
        vpn = vpn_of(c, 0, 2, 3, 4);
        leaf = map_leaf(c, vpn, 8'hdf, 8'hdf, gdata);
        q = make_req(c, vpn, acc, 1, 0);
        q.priv = PRIV_U;
        check(q, "implicit a bit", r);
        if (r.status != ST_GPF || !r.implicit || !r.abit) fail($sformatf("implicit a bit: %s", res_text(r)));
        q.private_walk = 0;
        q.gadue = 1;
        check(q, "implicit a bit, ordinary walk", r);
        expect_ops(0, 0, "ordinary walk");

        // g leaf of the leaf's page without d, or without w, under gadue 0 and 1
        for (int gw = 0; gw < 2; gw++) begin
          for (int gadue = 0; gadue < 2; gadue++) begin
            new_test($sformatf("two-stage, leaf page g leaf %s, gadue %0d, gmode %0d, access %0d",
                               gw ? "without w" : "without d", gadue, gmode, acc));
            c = make_ctx(KIND_VS, 1, gmode);
            vpn = vpn_of(c, 0, 2, 3, 4);
            leaf = map_leaf(c, vpn, 8'h1f, 8'hdf, gdata);
            gtable = table_gleaf(c, vpn, 0);
            mem[gtable>>3] = rd(gtable) & ~(gw ? 64'h84 : 64'h80);
            q = make_req(c, vpn, acc, 1, 1'(gadue));
            q.priv = PRIV_U;
            check(q, "leaf page", r);
            if (gw || !gadue) begin
              if (r.status != ST_GPF || !r.implicit || !r.implw) fail($sformatf("implicit write: %s", res_text(r)));
            end else if (rd(gtable) % 256 < 128) begin
              fail("d of the leaf page's g leaf not set");
            end
          end
        end

        // final g leaf alone, and kind G
        for (int kind = 1; kind < 3; kind++) begin
          new_test($sformatf("final g leaf, kind %0d, gmode %0d, access %0d", kind, gmode, acc));
          c = make_ctx(kind, 1, gmode);
          vpn = vpn_of(c, 0, 2, 3, 4);
          leaf = map_leaf(c, vpn, kind == KIND_G ? 8'h1f : 8'hdf, 8'h5f, gdata);
          q = make_req(c, vpn, acc, 1, 1);
          q.priv = PRIV_U;
          check(q, "final g leaf", r);
          expect_ops(acc == ACC_STORE || kind == KIND_G ? 1 : 0, acc == ACC_STORE || kind == KIND_G ? 1 : 0,
                     "final g leaf");
          // enables zero: the walk writes nothing
          new_test($sformatf("final g leaf, enables zero, kind %0d, gmode %0d, access %0d", kind, gmode, acc));
          c = make_ctx(kind, 1, gmode);
          leaf = map_leaf(c, vpn, 8'h1f, 8'h1f, gdata);
          q = make_req(c, vpn, acc, 0, 0);
          q.priv = PRIV_U;
          check(q, "enables zero", r);
          expect_ops(0, 0, "enables zero");
          if (r.status != ST_OK || (kind == KIND_G ? r.gperm[4] : r.s1perm[5]))
            fail($sformatf("a clear leaf, enables zero: %s", res_text(r)));
        end
      end
    end
  endtask

  // The g leaf of the vs leaf's page loses U, or W, to another master between the walk's
  // read and its exclusive read: the implicit write needs both, so the walk ends with a retry.
  task automatic t_gleaf_recheck();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] gdata;
    logic [55:0] gtable;
    logic [63:0] leaf_before;
    logic [63:0] gleaf_after;
    for (int gmode = 1; gmode <= 2; gmode++) begin
      for (int abit = 0; abit < 2; abit++) begin
        for (int how = 0; how < 2; how++) begin
          new_test($sformatf("leaf page g leaf loses %s, vs leaf a %0d, gmode %0d", how ? "w" : "u", abit, gmode));
          c = make_ctx(KIND_VS, 1, gmode);
          vpn = vpn_of(c, 0, 6, 7, 8);
          leaf = map_leaf(c, vpn, abit ? 8'h5f : 8'h1f, 8'hdf, gdata);
          gtable = table_gleaf(c, vpn, 0);
          mem[gtable>>3] = rd(gtable) & ~bit_of(D);
          q = make_req(c, vpn, ACC_STORE, 1, 1);
          q.priv = PRIV_U;
          xr_change[0] = how ? CHG_WRITE : CHG_USER;
          leaf_before = rd(leaf);
          gleaf_after = rd(gtable) & ~bit_of(how ? W : U);
          check(q, "changed leaf page g leaf", r);
          if (r !== retry_result()) fail($sformatf("changed leaf page g leaf: %s", res_text(r)));
          expect_ops(1, 0, "changed leaf page g leaf");
          if (rd(leaf) !== leaf_before) fail($sformatf("vs leaf %016h after a retry", rd(leaf)));
          if (rd(gtable) !== gleaf_after) fail($sformatf("leaf page g leaf %016h after a retry", rd(gtable)));
        end
      end
    end
  endtask

  // exclusive responses, lost monitors and changed ptes at the kind S leaf
  task automatic t_responses();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] unused;
    string xr_name[4] = '{"exokay", "okay", "slverr", "decerr"};
    string chg_name[7] = '{"none", "global", "invalid", "pointer", "user", "ad", "write"};
    for (int ct = 0; ct < 2; ct++) begin
      for (int m = 1; m < 4; m++) begin
        new_test($sformatf("exclusive read %s, ct %0d", xr_name[m], ct));
        c = make_ctx(KIND_S, 1, 0);
        vpn = vpn_of(c, 0, 2, 3, 4);
        leaf = map_leaf(c, vpn, 8'h0f, 8'h0, unused);
        q = make_req(c, vpn, ACC_LOAD, 1, 0);
        q.ct = 1'(ct);
        xr_mode[0] = m;
        check(q, "exclusive read", r);
        if (r.status != ST_AF) fail($sformatf("exclusive read %s: %s", xr_name[m], res_text(r)));
      end
      for (int m = 1; m < 4; m++) begin
        for (int second = 0; second < 2; second++) begin
          new_test($sformatf("write %0d then %0d, ct %0d", m, second ? m : 0, ct));
          c = make_ctx(KIND_S, 2, 0);
          vpn = vpn_of(c, 1, 2, 3, 4);
          leaf = map_leaf(c, vpn, 8'h0f, 8'h0, unused);
          q = make_req(c, vpn, ACC_STORE, 1, 0);
          q.ct = 1'(ct);
          xw_mode[0] = m;
          if (second) xw_mode[1] = m;
          check(q, "write responses", r);
          if (m == XW_LOSE && second && !r.uretry) fail("two lost monitors without a retry response");
          if (m == XW_LOSE && !second && (r.status != ST_OK || rd(leaf) % 256 < 192))
            fail("lost monitor then exokay");
          if (m != XW_LOSE && r.status != ST_AF) fail("write error without an access fault");
        end
      end
      for (int how = 1; how < 7; how++) begin
        for (int twice = 0; twice < 2; twice++) begin
          new_test($sformatf("changed pte %s%s, ct %0d", chg_name[how], twice ? " twice" : "", ct));
          c = make_ctx(KIND_S, 1, 0);
          vpn = vpn_of(c, 0, 2, 3, 4);
          leaf = map_leaf(c, vpn, 8'h07, 8'h0, unused);
          q = make_req(c, vpn, ACC_STORE, 1, 0);
          q.ct = 1'(ct);
          xr_change[0] = how;
          if (twice) begin
            xw_mode[0] = XW_LOSE;
            xr_change[1] = CHG_GLOBAL;
          end
          check(q, "changed pte", r);
          if ((how == CHG_INVALID || how == CHG_POINTER || how == CHG_USER || how == CHG_WRITE || twice) && !r.uretry)
            fail($sformatf("changed pte: %s", res_text(r)));
          if (how == CHG_GLOBAL && !twice && (r.uretry || !r.s1perm[4]))
            fail($sformatf("changed pte that passes: %s", res_text(r)));
        end
      end
    end
  endtask

  // a fence while an exclusive write is out: the fence waits for b, nothing new issues
  task automatic t_stale();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] unused;
    res_t expected;
    op_q after;
    int waited;
    int write_seen;
    bit b_done;
    for (int lose = 0; lose < 2; lose++) begin
      for (int late = -1; late < 3; late++) begin
        new_test($sformatf("fence with a write out, lose %0d, delay %0d", lose, late));
        c = make_ctx(KIND_S, 1, 0);
        vpn = vpn_of(c, 0, 2, 3, 4);
        leaf = map_leaf(c, vpn, 8'h0f, 8'h0, unused);
        q = make_req(c, vpn, ACC_STORE, 1, 0);
        xw_mode[0] = lose ? XW_LOSE : XW_OK;
        seen.delete();
        xr_count = 0;
        xw_count = 0;
        adwrites = 0;
        adretries = 0;
        hold_b = 1;
        s_walk_req <= pack(q);
        s_walk_valid <= 1;
        do @(posedge clk); while (!s_walk_ready);
        s_walk_valid <= 0;
        waited = 0;
        if (late < 0) begin
          // the fence in the cycle that the write's address is taken
          aw_permille = 0;
          while (!aw_valid && waited++ < 2000) @(negedge clk);
          fence = '0;
          fence_valid = 1;
          aw_ready = 1;
          #1;
          if (!fence_wait) fail("fence_wait low in the fence cycle that takes the write");
          @(posedge clk);
          aw_permille = 600;
          fence_valid <= 0;
        end else begin
          while (!(aw_valid && aw_ready) && waited++ < 2000) @(posedge clk);
          repeat (late) @(posedge clk);
          fence <= '0;
          fence_valid <= 1;
          @(posedge clk);
          fence_valid <= 0;
          if (!fence_wait) fail("fence_wait low in the fence cycle");
        end
        for (int k = 0; k < 20; k++) begin
          @(posedge clk);
          if (!fence_wait) fail("fence_wait low while the write is out");
          if (ar_valid || aw_valid) fail("a new access from a stale walker");
        end
        write_seen = seen.size();
        hold_b = 0;
        b_done = 0;
        while (!b_done) begin
          @(posedge clk);
          b_done = b_valid && b_ready;
          if (!b_done && !fence_wait) fail("fence_wait low before b");
          if (ar_valid || aw_valid) fail("a new access before b");
        end
        @(posedge clk);
        if (fence_wait) fail("fence_wait high after b");
        clear_commands();
        if (adwrites != (lose ? 0 : 1)) fail("write event");
        // the walk begins again on the memory the write left
        expected = m_walk(q);
        waited = 0;
        while (!(m_wres_valid && m_wres_ready) && waited++ < 5000) begin
          @(posedge clk);
          if (fence_wait) fail("fence_wait without a write out");
        end
        r = m_wres[`GCR_WRES_XRES];
        after = seen[write_seen:$];
        if (r !== expected) fail($sformatf("after the restart\n  got      %s\n  expected %s", res_text(r),
                                           res_text(expected)));
        if (!same_ops(after, m_ops)) fail($sformatf("after the restart:%s\n  expected%s", ops_text(after),
                                                         ops_text(m_ops)));
        @(posedge clk);
      end
    end
  endtask

  // a fence while the exclusive read waits for its address, while its data is out, or while
  // the write waits for its address: the walk issues nothing more and begins again
  task automatic t_stale_pending();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] unused;
    res_t expected;
    op_q after;
    int waited;
    int mark;
    string where_name[3] = '{"read address", "read data", "write address"};
    for (int where = 0; where < 3; where++) begin
      new_test($sformatf("fence with the %s pending", where_name[where]));
      c = make_ctx(KIND_S, 2, 0);
      vpn = vpn_of(c, 1, 2, 3, 4);
      leaf = map_leaf(c, vpn, 8'h0f, 8'h0, unused);
      q = make_req(c, vpn, ACC_STORE, 1, 0);
      lat_r = 6;
      seen.delete();
      xr_count = 0;
      xw_count = 0;
      s_walk_req <= pack(q);
      s_walk_valid <= 1;
      do @(posedge clk); while (!s_walk_ready);
      s_walk_valid <= 0;
      waited = 0;
      // at the falling edge, so the fence and the ready of this cycle are set before the next edge
      if (where == 2) aw_permille = 0;
      while (waited++ < 2000) begin
        @(negedge clk);
        if (where == 0 && ar_valid && ar_lock) break;
        if (where == 1 && read_out && read_lock) break;
        if (where == 2 && aw_valid) break;
      end
      if (where == 0) begin
        ar_permille = 0;
        ar_ready = 0;
      end
      if (where == 2) aw_ready = 0;
      fence = '0;
      fence_valid = 1;
      mark = seen.size();
      @(posedge clk);
      fence_valid <= 0;
      clear_commands();
      for (int k = 0; k < 4; k++) begin
        @(posedge clk);
        if (fence_wait) fail("fence_wait with no write out");
        if (aw_valid) fail("a write from a stale walker");
        if (ar_valid && ar_lock) fail("an exclusive read from a stale walker");
      end
      ar_permille = 700;
      aw_permille = 600;
      expected = m_walk(q);
      waited = 0;
      while (!(m_wres_valid && m_wres_ready) && waited++ < 5000) @(posedge clk);
      r = m_wres[`GCR_WRES_XRES];
      after = seen[mark:$];
      if (r !== expected) fail($sformatf("after the restart\n  got      %s\n  expected %s", res_text(r),
                                         res_text(expected)));
      if (!same_ops(after, m_ops)) fail($sformatf("after the restart:%s\n  expected%s", ops_text(after),
                                                  ops_text(m_ops)));
      if (!same_memory()) fail("memory after the restarted walk differs from the reference");
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------
  // random tables and requests
  function automatic logic [7:0] rand_flags(bit gstage);
    logic [7:0] f = 8'h01;
    case (range(0, 4))
      0: f |= 8'h02;
      1: f |= 8'h06;
      2: f |= 8'h08;
      3: f |= 8'h0a;
      default: f |= 8'h0e;
    endcase
    if (chance(gstage ? 900 : 500)) f[U] = 1;
    if (chance(600)) f[A] = 1;
    if (chance(500)) f[D] = 1;
    if (chance(200)) f[G] = 1;
    if (chance(20)) f[V] = 0;
    return f;
  endfunction

  // Sv57 and Sv57x4: every pair of modes in constant time, the eight updates of an Sv57
  // first stage, level-4 leaves at each stage, and gpas above the g-stage range
  task automatic t_sv57();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] leaf;
    logic [55:0] gdata;
    logic [55:0] gslot;
    logic [43:0] big;
    for (int s1mode = 1; s1mode <= 3; s1mode++) begin
      for (int gmode = 1; gmode <= 3; gmode++) begin
        new_test($sformatf("constant time, s1 mode %0d over g mode %0d", s1mode, gmode));
        c = make_ctx(KIND_VS, s1mode, gmode);
        vpn = s1mode == 3 ? vpn_of5(17, 1, 2, 3, 4) : vpn_of(c, 1, 2, 3, 4);
        leaf = map_leaf(c, vpn, 8'hdf, 8'hdf, gdata);
        q = make_req(c, vpn, ACC_LOAD, 1, 1);
        q.ct = 1;
        check(q, "constant time", r);
        if (count_ops(seen, OP_READ) != levels_of(s1mode) * (levels_of(gmode) + 1) + levels_of(gmode))
          fail($sformatf("constant time: %0d reads", count_ops(seen, OP_READ)));
      end
      for (int kind = 0; kind < 3; kind += 2) begin
        new_test($sformatf("constant time, one stage, kind %0d, mode %0d", kind, s1mode));
        c = make_ctx(kind, s1mode, s1mode);
        vpn = s1mode == 3 ? vpn_of5(kind == KIND_G ? 1500 : 17, 1, 2, 3, 4) : vpn_of(c, 1, 2, 3, 4);
        leaf = map_leaf(c, vpn, 8'hdf, 8'hdf, gdata);
        q = make_req(c, vpn, ACC_LOAD, 0, 0);
        q.ct = 1;
        check(q, "constant time, one stage", r);
        if (count_ops(seen, OP_READ) != levels_of(s1mode))
          fail($sformatf("constant time, one stage: %0d reads", count_ops(seen, OP_READ)));
      end
    end

    // one g leaf for each of the five vs table pages, d of the leaf page's g leaf, the
    // vs leaf and the final g leaf
    for (int gmode = 1; gmode <= 3; gmode++) begin
      new_test($sformatf("Sv57 over g mode %0d, every leaf clear", gmode));
      table_gflags = 8'h1f;
      c = make_ctx(KIND_VS, 3, gmode);
      vpn = vpn_of5(200, 9, 2, 3, 4);
      leaf = map_leaf(c, vpn, 8'h1f, 8'h1f, gdata);
      q = make_req(c, vpn, ACC_STORE, 1, 1);
      q.priv = PRIV_U;
      q.ct = gmode == 3;
      check(q, "eight updates", r);
      expect_ops(8, 8, "eight updates");
      if (r.status != ST_OK || !r.gperm[5] || !r.s1perm[6]) fail($sformatf("eight updates: %s", res_text(r)));
    end

    // level-4 leaves: kind S, kind G, and a two-stage walk with both
    big = 44'h5 << 36;
    for (int misaligned = 0; misaligned < 2; misaligned++) begin
      new_test($sformatf("level-4 first-stage leaf, misaligned %0d", misaligned));
      c = make_ctx(KIND_S, 3, 0);
      vpn = vpn_of5(33, 1, 2, 3, 4);
      void'(s1_map(c, vpn, 4, pte(big | (misaligned ? 44'h200 : 44'h0), 8'hcf)));
      q = make_req(c, vpn, ACC_LOAD, 0, 0);
      check(q, "level-4 first-stage leaf", r);
      if (r.status != (misaligned ? ST_PF : ST_OK) || (!misaligned && r.size != 5))
        fail($sformatf("level-4 first-stage leaf: %s", res_text(r)));

      new_test($sformatf("level-4 g leaf, misaligned %0d", misaligned));
      c = make_ctx(KIND_G, 0, 3);
      vpn = vpn_of5(1900, 1, 2, 3, 4);
      gslot = g_slot(c, vpn, 4);
      mem[gslot>>3] = pte(big | (misaligned ? 44'h8000 : 44'h0), 8'hdf);
      q = make_req(c, vpn, ACC_LOAD, 0, 0);
      check(q, "level-4 g leaf", r);
      if (r.status != (misaligned ? ST_GPF : ST_OK) || (!misaligned && r.size != 5))
        fail($sformatf("level-4 g leaf: %s", res_text(r)));
    end
    new_test("level-4 leaves at both stages");
    c = make_ctx(KIND_VS, 3, 3);
    vpn = vpn_of5(12, 1, 2, 3, 4);
    void'(s1_map(c, vpn, 4, pte(44'h3 << 36, 8'hdf)));
    gslot = g_slot(c, 47'(44'h3 << 36), 4);
    mem[gslot>>3] = pte(big, 8'hdf);
    q = make_req(c, vpn, ACC_LOAD, 0, 0);
    check(q, "level-4 leaves at both stages", r);
    if (r.status != ST_OK || r.size != 5 || r.s1size != 5) fail($sformatf("level-4 leaves: %s", res_text(r)));

    // gpas above the range of each g mode: a kind-G page, and a vs leaf's page
    for (int gmode = 1; gmode <= 2; gmode++) begin
      new_test($sformatf("kind G above the range, g mode %0d", gmode));
      c = make_ctx(KIND_G, 0, gmode);
      vpn = 47'h1 << 46 | 47'h123;
      q = make_req(c, vpn, ACC_LOAD, 0, 0);
      check(q, "kind G above the range", r);
      if (r.status != ST_GPF || r.gpage != vpn) fail($sformatf("kind G above the range: %s", res_text(r)));

      new_test($sformatf("vs leaf above the range, g mode %0d", gmode));
      c = make_ctx(KIND_VS, 3, gmode);
      vpn = vpn_of5(40, 1, 2, 3, 4);
      void'(s1_map(c, vpn, 0, pte(44'hedc_ba98_7654, 8'hdf)));
      q = make_req(c, vpn, ACC_LOAD, 0, 0);
      check(q, "vs leaf above the range", r);
      if (r.status != ST_GPF || r.gpage != 47'h0edc_ba98_7654)
        fail($sformatf("vs leaf above the range: %s", res_text(r)));
    end
  endtask

  // A detached walk, by its request or by a fence that marks it, answers with the
  // translation of its own context and inserts nothing into either walk cache.
  task automatic t_detach();
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] gdata;
    res_t expected;
    int waited;
    int reads;
    int after_fence;
    for (int kind = 0; kind < 3; kind++) begin
      for (int detach = 0; detach < 2; detach++) begin
        new_test($sformatf("detach bit %0d, kind %0d", detach, kind));
        c = make_ctx(kind, 3, 3);
        vpn = vpn_of5(kind == KIND_G ? 1200 : 100, 5, 6, 7, 8);
        void'(map_leaf(c, vpn, 8'hdf, 8'hdf, gdata));
        q = make_req(c, vpn, ACC_LOAD, 0, 0);
        q.detach = 1'(detach);
        check(q, "detach bit", r);
        if (got_detach != detach) fail($sformatf("detach flag %0d of the result", got_detach));
        if (detach && inserts != 0) fail($sformatf("%0d walk-cache inserts from a detached walk", inserts));
        if (!detach && inserts == 0) fail("no walk-cache insert from an ordinary walk");
      end
    end

    // a fence after some reads: the walk begins again, detached, and still answers
    for (int mark = 1; mark < 4; mark++) begin
      new_test($sformatf("fence marks the walk after %0d reads", mark));
      c = make_ctx(KIND_VS, 3, 2);
      vpn = vpn_of5(77, 5, 6, 7, 8);
      void'(map_leaf(c, vpn, 8'hdf, 8'hdf, gdata));
      q = make_req(c, vpn, ACC_LOAD, 0, 0);
      expected = m_walk(q);
      seen.delete();
      inserts = 0;
      s_walk_req <= pack(q);
      s_walk_valid <= 1;
      do @(posedge clk); while (!s_walk_ready);
      s_walk_valid <= 0;
      reads = 0;
      waited = 0;
      while (reads < mark && waited++ < 5000) begin
        @(posedge clk);
        if (ar_valid && ar_ready) reads++;
      end
      fence <= '0;
      fence[`GCR_FENCE_TYPE] <= `GCR_FENCE_GVMA;
      fence_valid <= 1;
      @(posedge clk);
      #1;
      fence_valid <= 0;
      after_fence = inserts;
      waited = 0;
      while (!(m_wres_valid && m_wres_ready) && waited++ < 20000) @(posedge clk);
      r = m_wres[`GCR_WRES_XRES];
      if (r !== expected) fail($sformatf("after the fence\n  got      %s\n  expected %s", res_text(r),
                                         res_text(expected)));
      if (!m_wres[`GCR_WRES_DETACH]) fail("a walk marked by a fence answers without the detach flag");
      if (inserts != after_fence) fail("a walk-cache insert after the fence");
      @(posedge clk);
      @(posedge clk);
    end
  endtask

  task automatic t_random(int count);
    ctx_t c;
    req_t q;
    logic [46:0] vpn;
    logic [55:0] gdata;
    int kind;
    for (int n = 0; n < count; n++) begin
      kind = range(0, 2);
      new_test($sformatf("random %0d", n));
      lat_r = range(0, 4);
      lat_b = range(0, 4);
      table_gflags = chance(300) ? rand_flags(1) | 8'h01 : 8'hdf;
      c = make_ctx(kind, range(1, 3), kind == KIND_S ? 0 : range(chance(200) ? 0 : 1, 3));
      if (kind == KIND_G && c.gmode == 3) vpn = vpn_of5(range(0, 2047), range(0, 511), range(0, 511), range(0, 511), range(0, 511));
      else if (kind != KIND_G && c.s1mode == 3) vpn = vpn_of5(range(0, 255), range(0, 511), range(0, 511), range(0, 511), range(0, 511));
      else vpn = vpn_of(c, range(0, 511), range(0, 511), range(0, 511), range(0, 511));
      void'(map_leaf(c, vpn, rand_flags(kind == KIND_G), rand_flags(1), gdata));
      q = make_req(c, vpn, range(0, 3), chance(700), chance(700));
      q.priv = chance(500) ? PRIV_U : PRIV_S;
      q.sum = chance(500);
      q.mxr = chance(300);
      q.gmxr = chance(300);
      q.ct = chance(200);
      q.private_walk = chance(850);
      for (int k = 0; k < 8; k++) begin
        if (chance(60)) xr_mode[k] = range(1, 3);
        if (chance(120)) xr_change[k] = range(1, 6);
        if (chance(120)) xw_mode[k] = range(1, 3);
      end
      check(q, "random walk", r);
      cov_retry += r.uretry;
      cov_writes += count_ops(seen, OP_XWRITE);
    end
  endtask

  initial begin
    errors = 0;
    done = 0;
    cycle = 0;
    rst = 1;
    s_walk_valid = 0;
    s_walk_req = '0;
    m_wres_ready = 1;
    r_valid = 0;
    r_data = '0;
    r_resp = '0;
    b_valid = 0;
    b_resp = '0;
    ar_permille = 700;
    aw_permille = 600;
    hold_b = 0;
    fence_valid = 0;
    fence = '0;
    cov_retry = 0;
    cov_writes = 0;
    wait (start);
    rng = 64'h9E3779B97F4A7C15 ^ (longint'(seed) << 8) ^ longint'(CASE_ID + 1);
    if (only_case >= 0 && only_case != CASE_ID) begin
      done = 1;
    end else begin
      t_first_stage();
      t_two_stage();
      t_gleaf_recheck();
      t_responses();
      t_stale();
      t_stale_pending();
      t_sv57();
      t_detach();
      t_random(800 * scale);
      if (cov_retry == 0 || cov_writes == 0) fail("random walks made no write or no retry");
      $display("update case %0d: %0d cycles, %0d random retries, %0d random writes, %0d errors", CASE_ID, cycle,
               cov_retry, cov_writes, errors);
      done = 1;
    end
  end

endmodule
