`include "gcr_defs.vh"

// one parameter point of the register file with models of its register table and neighbours
module csr_env #(
    parameter int NCORES      = 2,
    parameter int L1_ENTRIES  = 8,
    parameter int L2_ENTRIES  = 512,
    parameter int L2_WAYS     = 4,
    parameter int NWALKERS    = 2,
    parameter int NDOMAINS    = 2,
    parameter int SP_ENTRIES  = 16,
    parameter int PWC_ENTRIES = 8,
    parameter int ENV_ID      = 0
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  localparam int NL1 = 2 * NCORES;
  localparam int NBANKS = `GCR_NBANKS;
  localparam int DOM_W = `GCR_DOM_W;
  localparam int REC_W = `GCR_FREC_W;
  localparam int QUOTA_W = `GCR_QUOTA_W;
  localparam int DL_W = `GCR_CT_DL_W;
  localparam int NCNT = 11;
  localparam int K_ADWRITE = 9;
  localparam int K_ADRETRY = 10;
  localparam int FQ_DEPTH = 16;
  localparam int COUNT_DELAY = 3;
  localparam int MAX_REPORTS = 20;
  localparam int TRANSFERS = 3000;

  // register map of the specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAM0 = 12'h004;
  localparam logic [11:0] A_PARAM1 = 12'h008;
  localparam logic [11:0] A_PARAM2 = 12'h00C;
  localparam logic [11:0] A_IRQ_EN = 12'h010;
  localparam logic [11:0] A_FQ_STATUS = 12'h014;
  localparam logic [11:0] A_FQ_POP = 12'h018;
  localparam logic [11:0] A_FQ_INFO = 12'h01C;
  localparam logic [11:0] A_FQ_VA_LO = 12'h020;
  localparam logic [11:0] A_FQ_VA_HI = 12'h024;
  localparam logic [11:0] A_FQ_GPA_LO = 12'h028;
  localparam logic [11:0] A_FQ_GPA_HI = 12'h02C;
  localparam logic [11:0] A_VERSION = 12'h030;
  localparam logic [11:0] A_FEATURES = 12'h034;
  localparam logic [11:0] A_KEY_STATUS = 12'h040;
  localparam logic [11:0] A_REKEY = 12'h044;

  function automatic logic [11:0] a_way_mask(int d);
    return 12'(32'h100 + 16 * d);
  endfunction

  function automatic logic [11:0] a_l1_quota(int d);
    return 12'(32'h104 + 16 * d);
  endfunction

  function automatic logic [11:0] a_ct_ctrl(int d);
    return 12'(32'h108 + 16 * d);
  endfunction

  function automatic logic [11:0] a_count(int d, int k);
    return 12'(32'h400 + 64 * d + 4 * k);
  endfunction

  // dut ports
  logic                          rst;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [                  11:0] paddr;
  logic [                  31:0] pwdata;
  logic [                   3:0] pstrb;
  logic [                   2:0] pprot;
  logic                          pready;
  logic [                  31:0] prdata;
  logic                          pslverr;
  logic                          irq;
  logic [  NDOMAINS*L2_WAYS-1:0] way_mask;
  logic [  NDOMAINS*QUOTA_W-1:0] quota;
  logic [          NDOMAINS-1:0] ct_enable;
  logic [     NDOMAINS*DL_W-1:0] ct_deadline;
  logic                          dflush_valid;
  logic                          dflush_ready;
  logic [          NDOMAINS-1:0] dflush_domains;
  logic                          rekey_valid;
  logic                          rekey_ready;
  logic [             DOM_W-1:0] rekey_domain;
  logic                          switch_valid;
  logic                          switch_ready;
  logic [             DOM_W-1:0] switch_domain;
  logic [          NDOMAINS-1:0] key_valid;
  logic [            NBANKS-1:0] stat_lookup;
  logic [            NBANKS-1:0] stat_hit;
  logic [            NBANKS-1:0] stat_retry;
  logic [      NBANKS*DOM_W-1:0] stat_domain;
  logic [            NBANKS-1:0] stat_drop;
  logic [      NBANKS*DOM_W-1:0] stat_drop_domain;
  logic [          NWALKERS-1:0] stat_walk;
  logic [    NWALKERS*DOM_W-1:0] stat_walk_domain;
  logic                          stat_pte;
  logic [             DOM_W-1:0] stat_pte_domain;
  logic [          NWALKERS-1:0] stat_adwrite;
  logic [    NWALKERS*DOM_W-1:0] stat_adwrite_domain;
  logic [          NWALKERS-1:0] stat_adretry;
  logic [    NWALKERS*DOM_W-1:0] stat_adretry_domain;
  logic [               NL1-1:0] fault_valid;
  logic [         NL1*REC_W-1:0] fault_rec;
  logic [               NL1-1:0] overrun_valid;
  logic [         NL1*DOM_W-1:0] overrun_domain;
  logic [            NCORES-1:0] stat_fence;
  logic [      NCORES*DOM_W-1:0] stat_fence_domain;

  gcr_csr #(
      .NCORES     (NCORES),
      .L1_ENTRIES (L1_ENTRIES),
      .L2_ENTRIES (L2_ENTRIES),
      .L2_WAYS    (L2_WAYS),
      .NWALKERS   (NWALKERS),
      .NDOMAINS   (NDOMAINS),
      .SP_ENTRIES (SP_ENTRIES),
      .PWC_ENTRIES(PWC_ENTRIES)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pprot      (pprot),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .irq              (irq),
      .way_mask         (way_mask),
      .quota            (quota),
      .ct_enable        (ct_enable),
      .ct_deadline      (ct_deadline),
      .dflush_valid     (dflush_valid),
      .dflush_ready     (dflush_ready),
      .dflush_domains   (dflush_domains),
      .rekey_valid      (rekey_valid),
      .rekey_ready      (rekey_ready),
      .rekey_domain     (rekey_domain),
      .switch_valid     (switch_valid),
      .switch_ready     (switch_ready),
      .switch_domain    (switch_domain),
      .key_valid        (key_valid),
      .stat_lookup      (stat_lookup),
      .stat_hit         (stat_hit),
      .stat_retry       (stat_retry),
      .stat_domain      (stat_domain),
      .stat_drop        (stat_drop),
      .stat_drop_domain (stat_drop_domain),
      .stat_walk        (stat_walk),
      .stat_walk_domain (stat_walk_domain),
      .stat_pte         (stat_pte),
      .stat_pte_domain  (stat_pte_domain),
      .stat_adwrite     (stat_adwrite),
      .stat_adwrite_domain(stat_adwrite_domain),
      .stat_adretry     (stat_adretry),
      .stat_adretry_domain(stat_adretry_domain),
      .fault_valid      (fault_valid),
      .fault_rec        (fault_rec),
      .overrun_valid    (overrun_valid),
      .overrun_domain   (overrun_domain),
      .stat_fence       (stat_fence),
      .stat_fence_domain(stat_fence_domain)
  );

  int reports;

  task automatic fail(string what);
    errors++;
    if (reports < MAX_REPORTS) begin
      $error("csr env %0d (NCORES %0d NDOMAINS %0d L2_WAYS %0d): %s", ENV_ID, NCORES, NDOMAINS,
             L2_WAYS, what);
    end
    reports++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // model state

  logic                  m_irq_en;
  logic [   L2_WAYS-1:0] m_way_mask     [NDOMAINS];
  logic [   QUOTA_W-1:0] m_quota        [NDOMAINS];
  logic                  m_ct_enable    [NDOMAINS];
  logic [      DL_W-1:0] m_ct_deadline  [NDOMAINS];
  logic [  NDOMAINS-1:0] m_pending;
  logic [  NDOMAINS-1:0] m_uncovered;
  logic [     REC_W-1:0] m_queue        [$];
  logic                  m_hold_valid   [NL1];
  logic [     REC_W-1:0] m_hold         [NL1];
  int                    m_last_moved;
  int                    m_dropped;
  int                    m_dropped_seen;
  int                    m_drop_pipe;
  logic [          31:0] m_count        [NDOMAINS] [NCNT];
  int                    m_count_pipe   [COUNT_DELAY-1] [NDOMAINS] [NCNT];
  int                    m_wfault_total;
  int                    m_popped;
  logic [     DOM_W-1:0] m_lowest_pending;
  logic                  m_lowest_any;
  logic                  rekey_valid_last;

  // transfer being answered
  logic                  t_active;
  logic                  t_write;
  logic [          11:0] t_addr;
  logic [          31:0] t_wdata;
  logic [           3:0] t_strb;
  logic                  t_error;
  logic [          31:0] t_rdata;

  // coverage of the cases the test must reach
  int                    cov_reads;
  int                    cov_writes;
  int                    cov_errors;
  int                    cov_wait_states;
  int                    cov_slot_drops;
  int                    cov_queue_drops;
  int                    cov_queue_full;
  int                    cov_flushes;
  int                    cov_flush_covered;
  int                    cov_rekeys;
  int                    cov_rekey_again;
  int                    cov_counter_reads;
  int                    cov_multi_events;
  int                    cov_release_reads;
  int                    cov_release_writes;
  int                    cov_ad_same_domain;
  int                    cov_ad_other_domains;
  int                    cov_gpa_high;

  task automatic model_reset();
    m_irq_en = 1'b0;
    for (int d = 0; d < NDOMAINS; d++) begin
      m_way_mask[d] = '1;
      m_quota[d] = QUOTA_W'(L1_ENTRIES);
      m_ct_enable[d] = 1'b0;
      m_ct_deadline[d] = '0;
      for (int k = 0; k < NCNT; k++) begin
        m_count[d][k] = '0;
        for (int s = 0; s < COUNT_DELAY - 1; s++) m_count_pipe[s][d][k] = 0;
      end
    end
    m_pending = '0;
    m_uncovered = '0;
    m_queue.delete();
    for (int l = 0; l < NL1; l++) begin
      m_hold_valid[l] = 1'b0;
      m_hold[l] = '0;
    end
    m_last_moved = NL1 - 1;
    m_dropped = 0;
    m_dropped_seen = 0;
    m_drop_pipe = 0;
    m_wfault_total = 0;
    m_popped = 0;
    m_lowest_any = 1'b0;
    m_lowest_pending = '0;
    t_active = 1'b0;
  endtask

  function automatic int effective_quota(logic [QUOTA_W-1:0] value);
    return (int'(value) > L1_ENTRIES) ? L1_ENTRIES : int'(value);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // address decode of the specification

  typedef enum int {
    R_NONE,
    R_ID,
    R_VERSION,
    R_FEATURES,
    R_PARAM0,
    R_PARAM1,
    R_PARAM2,
    R_IRQ_EN,
    R_FQ_STATUS,
    R_FQ_POP,
    R_FQ_INFO,
    R_FQ_VA_LO,
    R_FQ_VA_HI,
    R_FQ_GPA_LO,
    R_FQ_GPA_HI,
    R_KEY_STATUS,
    R_REKEY,
    R_WAY_MASK,
    R_L1_QUOTA,
    R_CT_CTRL,
    R_COUNT
  } reg_t;

  function automatic reg_t decode(logic [11:0] addr, output int domain, output int code);
    int offset;
    offset = int'(addr);
    domain = 0;
    code = 0;
    if (offset % 4 != 0) return R_NONE;
    case (offset)
      'h000: return R_ID;
      'h004: return R_PARAM0;
      'h008: return R_PARAM1;
      'h00C: return R_PARAM2;
      'h010: return R_IRQ_EN;
      'h014: return R_FQ_STATUS;
      'h018: return R_FQ_POP;
      'h01C: return R_FQ_INFO;
      'h020: return R_FQ_VA_LO;
      'h024: return R_FQ_VA_HI;
      'h028: return R_FQ_GPA_LO;
      'h02C: return R_FQ_GPA_HI;
      'h030: return R_VERSION;
      'h034: return R_FEATURES;
      'h040: return R_KEY_STATUS;
      'h044: return R_REKEY;
      default: ;
    endcase
    if (offset >= 'h100 && offset < 'h100 + 16 * NDOMAINS) begin
      domain = (offset - 'h100) / 16;
      case ((offset - 'h100) % 16)
        0: return R_WAY_MASK;
        4: return R_L1_QUOTA;
        8: return R_CT_CTRL;
        default: return R_NONE;
      endcase
    end
    if (offset >= 'h400 && offset < 'h400 + 64 * NDOMAINS) begin
      domain = (offset - 'h400) / 64;
      code = ((offset - 'h400) % 64) / 4;
      if (code < NCNT) return R_COUNT;
    end
    return R_NONE;
  endfunction

  function automatic bit read_only(reg_t r);
    return !(r inside {R_IRQ_EN, R_FQ_POP, R_REKEY, R_WAY_MASK, R_L1_QUOTA, R_CT_CTRL});
  endfunction

  function automatic bit spec_error(logic write, logic [11:0] addr, logic [3:0] strb,
                                    logic [31:0] wdata);
    int   domain;
    int   code;
    reg_t r;
    r = decode(addr, domain, code);
    if (r == R_NONE) return 1'b1;
    if (!write) return 1'b0;
    if (read_only(r)) return 1'b1;
    if (strb != 4'hF) return 1'b1;
    if (r == R_REKEY && int'(wdata[3:0]) >= NDOMAINS) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [REC_W-1:0] head_record();
    return (m_queue.size() > 0) ? m_queue[0] : '0;
  endfunction

  function automatic logic [31:0] spec_read(logic [11:0] addr);
    int          domain;
    int          code;
    reg_t        r;
    logic [31:0] value;
    logic [REC_W-1:0] head;
    logic [15:0] overflow;
    head = head_record();
    overflow = (m_dropped_seen > 16'hFFFF) ? 16'hFFFF : 16'(m_dropped_seen);
    r = decode(addr, domain, code);
    value = '0;
    case (r)
      R_ID: value = 32'h47435442;
      R_VERSION: value = 32'h00000104;
      R_FEATURES: value = 32'h0000000f;
      R_PARAM0: begin
        value[4:0] = 5'(NCORES);
        value[12:8] = 5'(NDOMAINS);
        value[19:16] = 4'(NWALKERS);
        value[30:24] = 7'(L1_ENTRIES);
      end
      R_PARAM1: begin
        value[13:0]  = 14'(L2_ENTRIES);
        value[20:16] = 5'(L2_WAYS);
      end
      R_PARAM2: begin
        value[7:0]   = 8'(SP_ENTRIES);
        value[22:16] = 7'(PWC_ENTRIES);
      end
      R_IRQ_EN: value[0] = m_irq_en;
      R_FQ_STATUS: begin
        value[4:0]   = 5'(m_queue.size());
        value[31:16] = overflow;
      end
      R_FQ_INFO: begin
        value[3:0] = head[3:0];
        value[7:4] = head[7:4];
        value[12:8] = head[12:8];
        value[13] = head[13];
      end
      R_FQ_VA_LO: value = head[14+:32];
      R_FQ_VA_HI: value = head[46+:32];
      R_FQ_GPA_LO: value = head[78+:32];
      R_FQ_GPA_HI: value = head[110+:32];
      R_KEY_STATUS: begin
        for (int d = 0; d < NDOMAINS; d++) begin
          value[d] = key_valid[d];
          value[16+d] = m_pending[d];
        end
      end
      R_WAY_MASK: value[L2_WAYS-1:0] = m_way_mask[domain];
      R_L1_QUOTA: value[QUOTA_W-1:0] = m_quota[domain];
      R_CT_CTRL: begin
        value[0] = m_ct_enable[domain];
        value[31:16] = m_ct_deadline[domain];
      end
      R_COUNT: value = m_count[domain][code];
      default: value = '0;
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // model step, once per cycle on the values before the clock edge

  logic [NDOMAINS-1:0] step_flush;
  logic [NDOMAINS-1:0] step_rekey;
  logic                step_pop;

  always @(posedge clk) begin
    if (rst) begin
      if (pready || pslverr) fail("pready or pslverr high in reset");
      model_reset();
      rekey_valid_last <= 1'b0;
    end else begin
      step_flush = '0;
      step_rekey = '0;
      step_pop   = 1'b0;

      // policy outputs and irq as the model holds them
      for (int d = 0; d < NDOMAINS; d++) begin
        if (way_mask[d*L2_WAYS+:L2_WAYS] != m_way_mask[d]) fail($sformatf("way_mask %0d", d));
        if (quota[d*QUOTA_W+:QUOTA_W] != m_quota[d]) fail($sformatf("quota %0d", d));
        if (ct_enable[d] != m_ct_enable[d]) fail($sformatf("ct_enable %0d", d));
        if (ct_deadline[d*DL_W+:DL_W] != m_ct_deadline[d]) fail($sformatf("ct_deadline %0d", d));
      end
      if (irq != (m_irq_en && m_queue.size() != 0)) begin
        fail($sformatf("irq %0b with enable %0b and %0d records", irq, m_irq_en, m_queue.size()));
      end

      // decode in the setup phase, or in the first access cycle without one
      if (psel && !t_active) begin
        t_active = 1'b1;
        t_write = pwrite;
        t_addr = paddr;
        t_wdata = pwdata;
        t_strb = pstrb;
        t_error = spec_error(pwrite, paddr, pstrb, pwdata);
        t_rdata = (pwrite || t_error) ? 32'd0 : spec_read(paddr);
        if (penable) cov_wait_states++;
      end

      // completion
      if (psel && penable && pready) begin
        int   domain;
        int   code;
        reg_t r;
        if (!t_active) fail("pready in an access phase that was never decoded");
        if (pslverr != t_error) begin
          fail($sformatf("%s %03x: pslverr %0b, expected %0b", t_write ? "write" : "read",
                         t_addr, pslverr, t_error));
        end
        if (prdata != t_rdata) begin
          fail($sformatf("read %03x: %08x, expected %08x", t_addr, prdata, t_rdata));
        end
        if (t_error) cov_errors++;
        else if (t_write) cov_writes++;
        else cov_reads++;
        r = decode(t_addr, domain, code);
        if (!t_write && !t_error && r == R_COUNT) cov_counter_reads++;
        if (r inside {R_VERSION, R_FEATURES}) begin
          if (t_write && t_error) cov_release_writes++;
          else if (!t_write && !t_error) cov_release_reads++;
        end
        if (t_write && !t_error) begin
          case (r)
            R_IRQ_EN: m_irq_en = t_wdata[0];
            R_FQ_POP: step_pop = t_wdata[0];
            R_REKEY: begin
              if (m_pending[t_wdata[3:0]]) cov_rekey_again++;
              step_rekey[t_wdata[3:0]] = 1'b1;
            end
            R_WAY_MASK: begin
              m_way_mask[domain] = t_wdata[L2_WAYS-1:0];
              step_flush[domain] = 1'b1;
            end
            R_L1_QUOTA: begin
              if (effective_quota(t_wdata[QUOTA_W-1:0]) < effective_quota(m_quota[domain])) begin
                step_flush[domain] = 1'b1;
              end
              m_quota[domain] = t_wdata[QUOTA_W-1:0];
            end
            R_CT_CTRL: begin
              m_ct_enable[domain] = t_wdata[0];
              m_ct_deadline[domain] = t_wdata[31:16];
            end
            default: ;
          endcase
        end
        t_active = 1'b0;
      end else if (!psel) begin
        t_active = 1'b0;
      end

      // domain flushes: each flushed domain must be owed by a write before this cycle
      if (dflush_valid && dflush_ready) begin
        cov_flushes++;
        for (int d = 0; d < NDOMAINS; d++) begin
          if (dflush_domains[d] && !m_uncovered[d]) fail($sformatf("flush of domain %0d not requested", d));
        end
        m_uncovered = m_uncovered & ~dflush_domains;
      end
      for (int d = 0; d < NDOMAINS; d++) begin
        if (step_flush[d] && dflush_valid && !dflush_ready && dflush_domains[d]) cov_flush_covered++;
      end
      m_uncovered = m_uncovered | step_flush;

      // rekey: one at a time, lowest pending domain of the cycle before first
      if (rekey_valid && !rekey_valid_last) begin
        if (!m_lowest_any) fail("rekey requested with nothing pending");
        else if (rekey_domain != m_lowest_pending) begin
          fail($sformatf("rekey of domain %0d, expected %0d", rekey_domain, m_lowest_pending));
        end
      end
      m_lowest_any = 1'b0;
      for (int d = NDOMAINS - 1; d >= 0; d--) begin
        if (m_pending[d]) begin
          m_lowest_any = 1'b1;
          m_lowest_pending = DOM_W'(d);
        end
      end
      rekey_valid_last <= rekey_valid;
      if (rekey_valid && rekey_ready) cov_rekeys++;
      if (switch_valid && switch_ready) begin
        if (!m_pending[switch_domain]) fail("switch of a domain without a pending rekey");
        m_pending[switch_domain] = 1'b0;
        m_pending = m_pending | (step_rekey & ~(NDOMAINS'(1) << switch_domain));
      end else begin
        m_pending = m_pending | step_rekey;
      end

      // fault queue: one holding register per l1, one record moved per cycle
      begin
        int   grant;
        int   drops;
        logic pop_now;
        grant = -1;
        drops = 0;
        for (int n = 1; n <= NL1 && grant < 0; n++) begin
          int l;
          l = (m_last_moved + n) % NL1;
          if (m_hold_valid[l]) grant = l;
        end
        pop_now = step_pop && m_queue.size() > 0;
        if (grant >= 0) begin
          if (m_queue.size() == FQ_DEPTH && !step_pop) begin
            drops++;
            cov_queue_drops++;
          end else begin
            if (pop_now) begin
              void'(m_queue.pop_front());
              m_popped++;
              pop_now = 1'b0;
            end
            m_queue.push_back(m_hold[grant]);
          end
          m_hold_valid[grant] = 1'b0;
          m_last_moved = grant;
        end
        if (pop_now) begin
          void'(m_queue.pop_front());
          m_popped++;
        end
        if (m_queue.size() == FQ_DEPTH) cov_queue_full++;
        for (int l = 0; l < NL1; l++) begin
          if (fault_valid[l]) begin
            m_wfault_total++;
            if (m_hold_valid[l]) begin
              drops++;
              cov_slot_drops++;
            end else begin
              m_hold_valid[l] = 1'b1;
              m_hold[l] = fault_rec[l*REC_W+:REC_W];
            end
          end
        end
        m_dropped_seen = m_drop_pipe;
        m_dropped += drops;
        m_drop_pipe = m_dropped;
      end

      // counters: an event is visible three cycles later, an l1 event two cycles after its input
      begin
        int events[NDOMAINS][NCNT];
        int active;
        for (int d = 0; d < NDOMAINS; d++) for (int k = 0; k < NCNT; k++) events[d][k] = 0;
        active = 0;
        for (int b = 0; b < NBANKS; b++) begin
          events[stat_domain[b*DOM_W+:DOM_W]][`GCR_CNT_LOOKUP] += int'(stat_lookup[b]);
          events[stat_domain[b*DOM_W+:DOM_W]][`GCR_CNT_HIT] += int'(stat_hit[b]);
          events[stat_domain[b*DOM_W+:DOM_W]][`GCR_CNT_RETRY] += int'(stat_retry[b]);
          events[stat_drop_domain[b*DOM_W+:DOM_W]][`GCR_CNT_DROP] += int'(stat_drop[b]);
        end
        for (int w = 0; w < NWALKERS; w++) begin
          events[stat_walk_domain[w*DOM_W+:DOM_W]][`GCR_CNT_WALK] += int'(stat_walk[w]);
          events[stat_adwrite_domain[w*DOM_W+:DOM_W]][K_ADWRITE] += int'(stat_adwrite[w]);
          events[stat_adretry_domain[w*DOM_W+:DOM_W]][K_ADRETRY] += int'(stat_adretry[w]);
        end
        // several walkers' a/d events in one cycle, in one domain and across domains
        for (int k = K_ADWRITE; k <= K_ADRETRY; k++) begin
          int domains;
          domains = 0;
          for (int d = 0; d < NDOMAINS; d++) begin
            if (events[d][k] > 1) cov_ad_same_domain++;
            if (events[d][k] > 0) domains++;
          end
          if (domains > 1) cov_ad_other_domains++;
        end
        events[stat_pte_domain][`GCR_CNT_PTE] += int'(stat_pte);
        for (int l = 0; l < NL1; l++) begin
          events[fault_rec[l*REC_W+4+:DOM_W]][`GCR_CNT_WFAULT] += int'(fault_valid[l]);
          events[overrun_domain[l*DOM_W+:DOM_W]][`GCR_CNT_OVERRUN] += int'(overrun_valid[l]);
        end
        for (int c = 0; c < NCORES; c++) begin
          events[stat_fence_domain[c*DOM_W+:DOM_W]][`GCR_CNT_FENCE] += int'(stat_fence[c]);
        end
        for (int d = 0; d < NDOMAINS; d++) begin
          for (int k = 0; k < NCNT; k++) begin
            // the l1 events arrive a cycle after the event, so they take one stage less
            if (k == `GCR_CNT_WFAULT || k == `GCR_CNT_OVERRUN)
              m_count[d][k] += 32'(m_count_pipe[COUNT_DELAY-3][d][k]);
            else m_count[d][k] += 32'(m_count_pipe[COUNT_DELAY-2][d][k]);
            for (int s = COUNT_DELAY - 2; s > 0; s--) m_count_pipe[s][d][k] = m_count_pipe[s-1][d][k];
            m_count_pipe[0][d][k] = events[d][k];
            if (events[d][k] > 1) active++;
          end
        end
        if (active > 0) cov_multi_events++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // neighbours: event sources, flush sink, key unit

  int event_rate;
  logic ad_burst;
  int fence_burst;
  logic [NWALKERS*DOM_W-1:0] ad_burst_write_domain;
  logic [NWALKERS*DOM_W-1:0] ad_burst_retry_domain;
  int fault_rate;
  int flush_ready_rate;
  logic fault_inject;
  logic [REC_W-1:0] fault_inject_rec;

  function automatic logic [DOM_W-1:0] rand_domain();
    return DOM_W'($urandom % NDOMAINS);
  endfunction

  function automatic logic [REC_W-1:0] rand_record(int l);
    logic [REC_W-1:0] rec;
    rec = REC_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
    rec[3:0] = 4'(l / 2);
    rec[7:4] = rand_domain();
    return rec;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // The operation that a core's fence port accepts in a cycle of the burst, and its domain.
  // The shootdown unit raises a core's event for FENCE, INVAL and code 3, never for ORDER.
  function automatic logic [1:0] burst_op(int c, int cycle);
    return 2'((c + cycle) % 4);
  endfunction

  function automatic logic [DOM_W-1:0] burst_domain(int c, int cycle);
    return ((c + 2 * cycle) % 3 == 0) ? DOM_W'(NDOMAINS - 1) : DOM_W'(0);
  endfunction

  always @(negedge clk) begin
    for (int b = 0; b < NBANKS; b++) begin
      stat_lookup[b] = chance(event_rate);
      stat_hit[b] = stat_lookup[b] && chance(60);
      stat_retry[b] = stat_lookup[b] && !stat_hit[b] && chance(30);
      stat_domain[b*DOM_W+:DOM_W] = chance(50) ? DOM_W'(0) : rand_domain();
      stat_drop[b] = chance(event_rate / 4);
      stat_drop_domain[b*DOM_W+:DOM_W] = rand_domain();
    end
    for (int w = 0; w < NWALKERS; w++) begin
      stat_walk[w] = chance(event_rate / 2);
      stat_walk_domain[w*DOM_W+:DOM_W] = rand_domain();
      stat_adwrite[w] = chance(event_rate / 2);
      stat_adwrite_domain[w*DOM_W+:DOM_W] = chance(50) ? DOM_W'(1) : rand_domain();
      stat_adretry[w] = chance(event_rate / 3);
      stat_adretry_domain[w*DOM_W+:DOM_W] = chance(50) ? DOM_W'(0) : rand_domain();
    end
    // one cycle of a/d events from every walker, in the domains the test chose
    if (ad_burst) begin
      stat_adwrite = '1;
      stat_adwrite_domain = ad_burst_write_domain;
      stat_adretry = '1;
      stat_adretry_domain = ad_burst_retry_domain;
      ad_burst = 1'b0;
    end
    stat_pte = chance(event_rate);
    stat_pte_domain = rand_domain();
    for (int l = 0; l < NL1; l++) begin
      fault_valid[l] = chance(fault_rate);
      fault_rec[l*REC_W+:REC_W] = rand_record(l);
      overrun_valid[l] = chance(event_rate / 2);
      overrun_domain[l*DOM_W+:DOM_W] = rand_domain();
    end
    for (int c = 0; c < NCORES; c++) begin
      stat_fence[c] = chance(event_rate / 2);
      stat_fence_domain[c*DOM_W+:DOM_W] = rand_domain();
    end
    // fence operations of every core in the cycles that the test counts down
    if (fence_burst > 0) begin
      fence_burst--;
      for (int c = 0; c < NCORES; c++) begin
        stat_fence[c] = burst_op(c, fence_burst) != `GCR_FOP_ORDER;
        stat_fence_domain[c*DOM_W+:DOM_W] = burst_domain(c, fence_burst);
      end
    end
    // one chosen record from l1 0 in place of the random ones
    if (fault_inject) begin
      fault_valid = '0;
      fault_valid[0] = 1'b1;
      fault_rec[0+:REC_W] = fault_inject_rec;
      fault_inject = 1'b0;
    end
    dflush_ready = chance(flush_ready_rate);
  end

  // key unit: rekeys only after every key is valid, one at a time, then a switch
  typedef enum int {
    K_IDLE,
    K_DRAW,
    K_SWITCH
  } kstate_t;
  kstate_t            k_state;
  int                 k_wait;

  always @(negedge clk) begin
    if (rst) begin
      k_state = K_IDLE;
      key_valid = '0;
      rekey_ready = 1'b0;
      switch_valid = 1'b0;
      switch_ready = 1'b0;
      switch_domain = '0;
    end else begin
      if (!(&key_valid) && chance(20)) key_valid = (key_valid << 1) | 1'b1;
      rekey_ready = (k_state == K_IDLE) && (&key_valid) && chance(70);
      switch_valid = k_state == K_SWITCH;
      switch_ready = chance(50);
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      case (k_state)
        K_IDLE: begin
          if (rekey_valid && rekey_ready) begin
            k_state <= K_DRAW;
            k_wait <= 1 + $urandom % 6;
            switch_domain <= rekey_domain;
          end
        end
        K_DRAW: begin
          if (rekey_valid) fail("second rekey requested while one is drawn");
          if (k_wait == 1) k_state <= K_SWITCH;
          k_wait <= k_wait - 1;
        end
        default: begin
          if (rekey_valid) fail("second rekey requested while one is switched");
          if (switch_valid && switch_ready) k_state <= K_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // apb master

  // the driver returns at a falling edge with the bus idle; the next transfer starts there
  // (back to back) or after further idle cycles
  logic [31:0] apb_rdata;
  logic        apb_error;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input bit skip_setup);
    int waits;
    psel = 1'b1;
    penable = skip_setup;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    if (!skip_setup) begin
      @(negedge clk);
      penable = 1'b1;
    end
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 4) begin
        fail($sformatf("access %03x not answered", addr));
        break;
      end
    end
    apb_rdata = prdata;
    apb_error = pslverr;
    if (waits != (skip_setup ? 1 : 0)) begin
      fail($sformatf("access %03x took %0d wait states", addr, waits));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = $urandom;
    paddr = 12'($urandom);
  endtask

  function automatic logic [11:0] rand_address();
    int d;
    int pick;
    d = chance(80) ? $urandom % NDOMAINS : $urandom % 16;
    pick = $urandom % 100;
    if (pick < 15) return 12'($urandom % 'h48) & ~12'h3;
    if (pick < 20) return A_FQ_POP;
    if (pick < 30) return A_FQ_STATUS + 12'(4 * ($urandom % 6));
    if (pick < 35) return A_KEY_STATUS;
    if (pick < 40) return A_REKEY;
    if (pick < 60) return 12'(32'h100 + 16 * d + 4 * ($urandom % 4));
    if (pick < 85) return 12'(32'h400 + 64 * d + 4 * ($urandom % 16));
    if (pick < 88) return 12'($urandom);
    return 12'($urandom) & ~12'h3;
  endfunction

  function automatic logic [31:0] rand_data(logic [11:0] addr);
    logic [31:0] value;
    value = $urandom;
    case ($urandom % 8)
      0: value = 32'd0;
      1: value = '1;
      2: value = 32'($urandom % (L1_ENTRIES + 8));
      3: value = 32'($urandom % 16);
      default: ;
    endcase
    if (addr == A_FQ_POP && chance(80)) value[0] = 1'b1;
    if (addr == A_REKEY && chance(80)) value = 32'($urandom % NDOMAINS);
    return value;
  endfunction

  task automatic transfer(logic write, logic [11:0] addr, logic [31:0] data);
    apb(write, addr, data, 4'hF, 1'b0);
  endtask

  task automatic pulse_reset(int cycles, bit setup_in_reset);
    rst = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    if (setup_in_reset) begin
      // the setup phase falls in reset, so the first access cycle is decoded with a wait state
      psel = 1'b1;
      pwrite = 1'b0;
      paddr = A_ID;
      pstrb = 4'h0;
      @(negedge clk);
      rst = 1'b0;
      penable = 1'b1;
      begin
        int waits;
        waits = 0;
        forever begin
          @(posedge clk);
          if (pready) break;
          waits++;
          if (waits > 4) begin
            fail("access after a setup phase in reset not answered");
            break;
          end
        end
        if (waits != 1) fail($sformatf("access after reset took %0d wait states", waits));
      end
    end else begin
      rst = 1'b0;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reports = 0;
    void'($urandom(seed * 1000 + ENV_ID));
    rst = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = '0;
    event_rate = 0;
    fault_rate = 0;
    flush_ready_rate = 50;
    cov_reads = 0;
    cov_writes = 0;
    cov_errors = 0;
    cov_wait_states = 0;
    cov_slot_drops = 0;
    cov_queue_drops = 0;
    cov_queue_full = 0;
    cov_flushes = 0;
    cov_flush_covered = 0;
    cov_rekeys = 0;
    cov_rekey_again = 0;
    cov_counter_reads = 0;
    cov_multi_events = 0;
    cov_release_reads = 0;
    cov_release_writes = 0;
    cov_ad_same_domain = 0;
    cov_ad_other_domains = 0;
    cov_gpa_high = 0;
    ad_burst = 1'b0;
    fence_burst = 0;
    fault_inject = 1'b0;
    fault_inject_rec = '0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);

    // reset values and the build's identity
    transfer(1'b0, A_ID, 0);
    transfer(1'b0, A_PARAM0, 0);
    transfer(1'b0, A_PARAM1, 0);
    transfer(1'b0, A_PARAM2, 0);

    // release registers are read-only, writes change nothing; version 1.4 with Svnapot,
    // Svadu, Sv57 and Svinval built
    transfer(1'b0, A_VERSION, 0);
    if (apb_rdata != 32'h00000104 || apb_error) fail($sformatf("VERSION %08x", apb_rdata));
    transfer(1'b0, A_FEATURES, 0);
    if (apb_rdata != 32'h0000000f || apb_error) fail($sformatf("FEATURES %08x", apb_rdata));
    if (!apb_rdata[2]) fail("FEATURES.SV57 reads zero");
    if (!apb_rdata[3]) fail("FEATURES.SVINVAL reads zero");
    transfer(1'b1, A_VERSION, 32'h00000100);
    transfer(1'b1, A_FEATURES, '1);
    apb(1'b1, A_FEATURES, 32'd0, 4'h1, 1'b0);
    transfer(1'b0, A_FEATURES, 0);
    transfer(1'b0, A_VERSION, 0);
    if (cov_release_reads != 4 || cov_release_writes != 3) begin
      fail($sformatf("release registers: %0d reads and %0d refused writes, expected 4 and 3",
                     cov_release_reads, cov_release_writes));
    end
    for (int d = 0; d < 16; d++) begin
      transfer(1'b0, a_way_mask(d), 0);
      transfer(1'b0, a_l1_quota(d), 0);
      transfer(1'b0, a_ct_ctrl(d), 0);
    end

    // random traffic in phases of event and fault load
    for (int phase = 0; phase < 6; phase++) begin
      event_rate = (phase % 3) * 30;
      fault_rate = (phase == 1) ? 20 : (phase == 4) ? 60 : 3;
      flush_ready_rate = (phase == 2) ? 5 : 60;
      if (phase == 3) pulse_reset(2 + $urandom % 3, 1'b1);
      for (int n = 0; n < TRANSFERS / 6; n++) begin
        logic [11:0] addr;
        logic        write;
        logic [ 3:0] strb;
        addr = rand_address();
        write = chance(50);
        strb = chance(95) ? 4'hF : 4'($urandom);
        apb(write, addr, rand_data(addr), strb, chance(4));
        if (chance(5)) begin
          // the same domain twice, so that a request finds its flush or rekey still waiting
          int d;
          d = $urandom % NDOMAINS;
          addr = chance(50) ? a_way_mask(d) : A_REKEY;
          transfer(1'b1, addr, (addr == A_REKEY) ? 32'(d) : $urandom);
          transfer(1'b1, addr, (addr == A_REKEY) ? 32'(d) : $urandom);
        end
        if (chance(30)) repeat ($urandom % 4) @(negedge clk);
      end
    end

    // fault flood until the overflow count saturates
    fault_rate = 100;
    repeat (70000 / NL1 + 100) @(negedge clk);
    transfer(1'b0, A_FQ_STATUS, 0);
    if (m_dropped_seen <= 16'hFFFF) fail("overflow count did not reach saturation");

    // quiet, then drain the queue and read every counter
    event_rate = 0;
    fault_rate = 0;
    flush_ready_rate = 100;
    repeat (40) @(negedge clk);
    for (int n = 0; n < FQ_DEPTH + 2; n++) begin
      transfer(1'b0, A_FQ_INFO, 0);
      transfer(1'b0, A_FQ_VA_LO, 0);
      transfer(1'b0, A_FQ_GPA_LO, 0);
      transfer(1'b0, A_FQ_GPA_HI, 0);
      transfer(1'b1, A_FQ_POP, 1);
    end

    // whole 64-bit GPAs through an empty queue: a kind-G GPA out of range, the top of the
    // Sv57x4 range, a VS-stage GPA above 2^50, and one in the low word only
    begin
      logic [63:0] gpa_case[4];
      logic [63:0] va_case;
      gpa_case[0] = 64'hC123_4567_89AB_CDEF;
      gpa_case[1] = 64'h07FF_FFFF_FFFF_F000;
      gpa_case[2] = 64'h0004_0000_0000_1234;
      gpa_case[3] = 64'h0000_0000_8765_4321;
      for (int n = 0; n < 4; n++) begin
        va_case = {$urandom, $urandom};
        fault_inject_rec = '0;
        fault_inject_rec[`GCR_FREC_CORE] = 4'd0;
        fault_inject_rec[`GCR_FREC_DOM] = DOM_W'(n % NDOMAINS);
        fault_inject_rec[`GCR_FREC_CAUSE] = `GCR_CAUSE_LOAD_GPF;
        fault_inject_rec[`GCR_FREC_VA] = va_case;
        fault_inject_rec[`GCR_FREC_GPA] = gpa_case[n];
        fault_inject = 1'b1;
        repeat (4) @(negedge clk);
        transfer(1'b0, A_FQ_STATUS, 0);
        if (apb_rdata[4:0] != 5'd1) fail($sformatf("GPA case %0d: %0d records queued", n, apb_rdata[4:0]));
        transfer(1'b0, A_FQ_GPA_LO, 0);
        if (apb_rdata != gpa_case[n][31:0]) begin
          fail($sformatf("GPA case %0d: FQ_GPA_LO %08x, expected %08x", n, apb_rdata, gpa_case[n][31:0]));
        end
        transfer(1'b0, A_FQ_GPA_HI, 0);
        if (apb_rdata != gpa_case[n][63:32]) begin
          fail($sformatf("GPA case %0d: FQ_GPA_HI %08x, expected %08x", n, apb_rdata, gpa_case[n][63:32]));
        end
        if (apb_rdata[31:18] != 14'd0) cov_gpa_high++;
        transfer(1'b0, A_FQ_VA_HI, 0);
        if (apb_rdata != va_case[63:32]) fail($sformatf("GPA case %0d: FQ_VA_HI %08x", n, apb_rdata));
        transfer(1'b1, A_FQ_POP, 1);
        transfer(1'b0, A_FQ_GPA_HI, 0);
        if (apb_rdata != 32'd0) fail($sformatf("GPA case %0d: FQ_GPA_HI %08x after the pop", n, apb_rdata));
      end
      if (cov_gpa_high != 3) fail($sformatf("%0d GPAs read above bit 49, expected 3", cov_gpa_high));
    end
    transfer(1'b0, A_FQ_STATUS, 0);
    transfer(1'b0, A_KEY_STATUS, 0);
    for (int d = 0; d < NDOMAINS; d++) begin
      for (int k = 0; k < NCNT; k++) transfer(1'b0, a_count(d, k), 0);
    end
    repeat (40) @(negedge clk);

    // every walker's a/d events in one cycle: all writes in the last domain, and the
    // retries of walker 0 in domain 0 and of the others in domain 1
    begin
      logic [31:0] count_before[2][2];
      logic [31:0] count_after[2][2];
      int          hi;
      hi = NDOMAINS - 1;
      for (int w = 0; w < NWALKERS; w++) begin
        ad_burst_write_domain[w*DOM_W+:DOM_W] = DOM_W'(hi);
        ad_burst_retry_domain[w*DOM_W+:DOM_W] = (w == 0) ? DOM_W'(0) : DOM_W'(1);
      end
      for (int k = 0; k < 2; k++) begin
        transfer(1'b0, a_count(k == 0 ? 0 : 1, K_ADRETRY), 0);
        count_before[k][1] = apb_rdata;
        transfer(1'b0, a_count(k == 0 ? 0 : hi, K_ADWRITE), 0);
        count_before[k][0] = apb_rdata;
      end
      ad_burst = 1'b1;
      repeat (5) @(negedge clk);
      for (int k = 0; k < 2; k++) begin
        transfer(1'b0, a_count(k == 0 ? 0 : 1, K_ADRETRY), 0);
        count_after[k][1] = apb_rdata;
        transfer(1'b0, a_count(k == 0 ? 0 : hi, K_ADWRITE), 0);
        count_after[k][0] = apb_rdata;
      end
      if (count_after[1][0] - count_before[1][0] != 32'(NWALKERS)) begin
        fail($sformatf("ADWRITE of domain %0d moved by %0d, expected %0d", hi,
                       count_after[1][0] - count_before[1][0], NWALKERS));
      end
      if (hi != 0 && count_after[0][0] != count_before[0][0]) fail("ADWRITE of domain 0 moved");
      if (count_after[0][1] - count_before[0][1] != 32'd1) begin
        fail($sformatf("ADRETRY of domain 0 moved by %0d, expected 1", count_after[0][1] - count_before[0][1]));
      end
      if (count_after[1][1] - count_before[1][1] != 32'(NWALKERS - 1)) begin
        fail($sformatf("ADRETRY of domain 1 moved by %0d, expected %0d",
                       count_after[1][1] - count_before[1][1], NWALKERS - 1));
      end
    end

    // Every core accepts an operation in each of eight cycles, the four codes in turn. An
    // INVAL adds to the FENCE counter of its domain like a FENCE, and an ORDER adds nothing.
    begin
      localparam int BURST = 8;
      logic [31:0] count_before[2];
      logic [31:0] count_after[2];
      int expected[2];
      int hi;
      hi = NDOMAINS - 1;
      expected[0] = 0;
      expected[1] = 0;
      for (int cycle = 0; cycle < BURST; cycle++) begin
        for (int c = 0; c < NCORES; c++) begin
          if (burst_op(c, cycle) != `GCR_FOP_ORDER) begin
            expected[burst_domain(c, cycle) == DOM_W'(hi)]++;
          end
        end
      end
      transfer(1'b0, a_count(0, `GCR_CNT_FENCE), 0);
      count_before[0] = apb_rdata;
      transfer(1'b0, a_count(hi, `GCR_CNT_FENCE), 0);
      count_before[1] = apb_rdata;
      fence_burst = BURST;
      repeat (BURST + 4) @(negedge clk);
      transfer(1'b0, a_count(0, `GCR_CNT_FENCE), 0);
      count_after[0] = apb_rdata;
      transfer(1'b0, a_count(hi, `GCR_CNT_FENCE), 0);
      count_after[1] = apb_rdata;
      for (int i = 0; i < 2; i++) begin
        if (count_after[i] - count_before[i] != 32'(expected[i])) begin
          fail($sformatf("FENCE of domain %0d moved by %0d over the burst, expected %0d",
                         i ? hi : 0, count_after[i] - count_before[i], expected[i]));
        end
      end
      if (expected[0] == 0 || expected[1] == 0) fail("fence burst left a domain without events");
    end

    // counters 11 to 15 are unmapped
    for (int k = NCNT; k < 16; k++) begin
      transfer(1'b0, a_count(0, k), 0);
      if (!apb_error) fail($sformatf("counter %0d mapped", k));
    end

    // end state: every flush and rekey served, the queue's books balance
    if (m_uncovered != '0) fail($sformatf("flushes never presented: %b", m_uncovered));
    if (m_pending != '0) fail($sformatf("rekeys never finished: %b", m_pending));
    if (m_queue.size() != 0) fail("fault queue not drained");
    if (cov_reads == 0 || cov_writes == 0 || cov_errors == 0) fail("access kinds not covered");
    if (cov_wait_states == 0) fail("no access without a setup phase");
    if (cov_slot_drops == 0 || cov_queue_drops == 0) fail("fault drops not covered");
    if (cov_flushes == 0 || cov_flush_covered == 0) fail("flush merging not covered");
    if (cov_rekeys == 0 || cov_rekey_again == 0) fail("rekeys not covered");
    if (cov_counter_reads == 0 || cov_multi_events == 0) fail("counters not covered");
    if (cov_ad_same_domain == 0 || cov_ad_other_domains == 0) begin
      fail($sformatf("a/d events of several walkers not covered: %0d in one domain, %0d across",
                     cov_ad_same_domain, cov_ad_other_domains));
    end
    $display("csr env %0d: %0d reads, %0d writes, %0d errors, %0d wait states, %0d slot drops, %0d queue drops, %0d flushes (%0d covered), %0d rekeys (%0d repeated), %0d counter reads, a/d events of several walkers %0d in one domain and %0d across",
             ENV_ID, cov_reads, cov_writes, cov_errors, cov_wait_states, cov_slot_drops,
             cov_queue_drops, cov_flushes, cov_flush_covered, cov_rekeys, cov_rekey_again,
             cov_counter_reads, cov_ad_same_domain, cov_ad_other_domains);
    done = 1'b1;
  end

endmodule

module tb_csr;

  localparam int NENVS = 4;
  localparam int WATCHDOG_CYCLES = 200000;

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

  csr_env #(
      .NCORES     (2),
      .L1_ENTRIES (8),
      .L2_ENTRIES (512),
      .L2_WAYS    (4),
      .NWALKERS   (2),
      .NDOMAINS   (2),
      .SP_ENTRIES (16),
      .PWC_ENTRIES(8),
      .ENV_ID     (0)
  ) u_env0 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  csr_env #(
      .NCORES     (8),
      .L1_ENTRIES (32),
      .L2_ENTRIES (2048),
      .L2_WAYS    (8),
      .NWALKERS   (6),
      .NDOMAINS   (16),
      .SP_ENTRIES (128),
      .PWC_ENTRIES(64),
      .ENV_ID     (1)
  ) u_env1 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[1]),
      .errors(errors[1])
  );

  csr_env #(
      .NCORES     (16),
      .L1_ENTRIES (64),
      .L2_ENTRIES (8192),
      .L2_WAYS    (16),
      .NWALKERS   (8),
      .NDOMAINS   (16),
      .SP_ENTRIES (128),
      .PWC_ENTRIES(64),
      .ENV_ID     (2)
  ) u_env2 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[2]),
      .errors(errors[2])
  );

  csr_env #(
      .NCORES     (4),
      .L1_ENTRIES (16),
      .L2_ENTRIES (1024),
      .L2_WAYS    (4),
      .NWALKERS   (3),
      .NDOMAINS   (5),
      .SP_ENTRIES (32),
      .PWC_ENTRIES(16),
      .ENV_ID     (3)
  ) u_env3 (
      .clk   (clk),
      .seed  (seed),
      .done  (done[3]),
      .errors(errors[3])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    int total;
    cycles = 0;
    wait (done[0] && done[1] && done[2] && done[3]);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
