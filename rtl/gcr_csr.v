`include "gcr_defs.vh"

module gcr_csr #(
    parameter NCORES      = 8,
    parameter L1_ENTRIES  = 32,
    parameter L2_ENTRIES  = 2048,
    parameter L2_WAYS     = 8,
    parameter NWALKERS    = 6,
    parameter NDOMAINS    = 16,
    parameter SP_ENTRIES  = 128,
    parameter PWC_ENTRIES = 64
) (
    input wire clk,
    input wire rst,

    // apb4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire irq,

    // policy
    output wire [     NDOMAINS*L2_WAYS-1:0] way_mask,
    output wire [NDOMAINS*`GCR_QUOTA_W-1:0] quota,
    output wire [             NDOMAINS-1:0] ct_enable,
    output wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,

    // domain flush requests
    output wire                dflush_valid,
    input  wire                dflush_ready,
    output wire [NDOMAINS-1:0] dflush_domains,

    // rekey
    output wire                  rekey_valid,
    input  wire                  rekey_ready,
    output wire [`GCR_DOM_W-1:0] rekey_domain,
    input  wire                  switch_valid,
    input  wire                  switch_ready,
    input  wire [`GCR_DOM_W-1:0] switch_domain,
    input  wire [  NDOMAINS-1:0] key_valid,

    // events
    input wire [           `GCR_NBANKS-1:0] stat_lookup,
    input wire [           `GCR_NBANKS-1:0] stat_hit,
    input wire [           `GCR_NBANKS-1:0] stat_retry,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_domain,
    input wire [           `GCR_NBANKS-1:0] stat_drop,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_drop_domain,
    input wire [              NWALKERS-1:0] stat_walk,
    input wire [   NWALKERS*`GCR_DOM_W-1:0] stat_walk_domain,
    input wire                              stat_pte,
    input wire [            `GCR_DOM_W-1:0] stat_pte_domain,
    input wire [              NWALKERS-1:0] stat_adwrite,
    input wire [   NWALKERS*`GCR_DOM_W-1:0] stat_adwrite_domain,
    input wire [              NWALKERS-1:0] stat_adretry,
    input wire [   NWALKERS*`GCR_DOM_W-1:0] stat_adretry_domain,
    input wire [              2*NCORES-1:0] fault_valid,
    input wire [  2*NCORES*`GCR_FREC_W-1:0] fault_rec,
    input wire [              2*NCORES-1:0] overrun_valid,
    input wire [   2*NCORES*`GCR_DOM_W-1:0] overrun_domain,
    input wire [                NCORES-1:0] stat_fence,
    input wire [     NCORES*`GCR_DOM_W-1:0] stat_fence_domain
);

  localparam NL1 = 2 * NCORES;
  localparam DOM_W = `GCR_DOM_W;
  localparam QUOTA_W = `GCR_QUOTA_W;
  localparam DL_W = `GCR_CT_DL_W;
  localparam REC_W = `GCR_FREC_W;
  localparam NCNT = `GCR_NCOUNTERS;
  localparam MAX_DOMAINS = 16;
  localparam [3:0] NCNT_CODES = NCNT[3:0];
  localparam [QUOTA_W-1:0] QUOTA_RESET = L1_ENTRIES[QUOTA_W-1:0];
  localparam GPA_W = `GCR_RSP_GPA_W;
  localparam WORD_W = 32;

  // register words
  localparam [31:0] ID_VALUE = 32'h47435442;
  localparam [31:0] VERSION_VALUE = {16'd0, `GCR_VERSION_MAJOR, `GCR_VERSION_MINOR};
  localparam [31:0] FEATURES_VALUE = (32'd1 << `GCR_FEATURE_SVNAPOT) |
      (32'd1 << `GCR_FEATURE_SVADU) | (32'd1 << `GCR_FEATURE_SV57) |
      (32'd1 << `GCR_FEATURE_SVINVAL);
  localparam [5:0] W_ID = 6'd0;
  localparam [5:0] W_PARAM0 = 6'd1;
  localparam [5:0] W_PARAM1 = 6'd2;
  localparam [5:0] W_PARAM2 = 6'd3;
  localparam [5:0] W_IRQ_EN = 6'd4;
  localparam [5:0] W_FQ_STATUS = 6'd5;
  localparam [5:0] W_FQ_POP = 6'd6;
  localparam [5:0] W_FQ_INFO = 6'd7;
  localparam [5:0] W_FQ_VA_LO = 6'd8;
  localparam [5:0] W_FQ_VA_HI = 6'd9;
  localparam [5:0] W_FQ_GPA_LO = 6'd10;
  localparam [5:0] W_FQ_GPA_HI = 6'd11;
  localparam [5:0] W_VERSION = 6'd12;
  localparam [5:0] W_FEATURES = 6'd13;
  localparam [5:0] W_KEY_STATUS = 6'd16;
  localparam [5:0] W_REKEY = 6'd17;
  localparam [1:0] D_WAY_MASK = 2'd0;
  localparam [1:0] D_L1_QUOTA = 2'd1;
  localparam [1:0] D_CT_CTRL = 2'd2;
  localparam [3:0] PAGE_GLOBAL = 4'h0;
  localparam [3:0] PAGE_DOMAIN = 4'h1;
  localparam [1:0] REGION_COUNT = 2'b01;

  // write targets
  localparam [2:0] T_NONE = 3'd0;
  localparam [2:0] T_IRQ_EN = 3'd1;
  localparam [2:0] T_FQ_POP = 3'd2;
  localparam [2:0] T_REKEY = 3'd3;
  localparam [2:0] T_WAY_MASK = 3'd4;
  localparam [2:0] T_L1_QUOTA = 3'd5;
  localparam [2:0] T_CT_CTRL = 3'd6;

  // build values
  localparam [4:0] P_NCORES = NCORES[4:0];
  localparam [4:0] P_NDOMAINS = NDOMAINS[4:0];
  localparam [3:0] P_NWALKERS = NWALKERS[3:0];
  localparam [6:0] P_L1_ENTRIES = L1_ENTRIES[6:0];
  localparam [13:0] P_L2_ENTRIES = L2_ENTRIES[13:0];
  localparam [4:0] P_L2_WAYS = L2_WAYS[4:0];
  localparam [7:0] P_SP_ENTRIES = SP_ENTRIES[7:0];
  localparam [6:0] P_PWC_ENTRIES = PWC_ENTRIES[6:0];
  localparam [31:0] PARAM0 = {
    1'b0, P_L1_ENTRIES, 4'd0, P_NWALKERS, 3'd0, P_NDOMAINS, 3'd0, P_NCORES
  };
  localparam [31:0] PARAM1 = {11'd0, P_L2_WAYS, 2'd0, P_L2_ENTRIES};
  localparam [31:0] PARAM2 = {9'd0, P_PWC_ENTRIES, 8'd0, P_SP_ENTRIES};

  // state
  reg                         irq_en_reg;
  reg  [NDOMAINS*L2_WAYS-1:0] way_mask_reg;
  reg  [NDOMAINS*QUOTA_W-1:0] quota_reg;
  reg  [        NDOMAINS-1:0] ct_enable_reg;
  reg  [   NDOMAINS*DL_W-1:0] ct_deadline_reg;
  reg  [        NDOMAINS-1:0] rekey_pending_reg;

  // fault queue and counters
  wire                        fq_pop;
  wire [           REC_W-1:0] fq_head;
  wire [                 4:0] fq_count;
  wire [                15:0] fq_overflow;
  wire [           DOM_W-1:0] cnt_domain;
  wire [                 3:0] cnt_code;
  wire [                31:0] cnt_data;
  wire [       NL1*DOM_W-1:0] wfault_domain;

  // apb decode in the setup phase
  wire [                 5:0] word = s_apb_paddr[7:2];
  wire [           DOM_W-1:0] reg_domain = s_apb_paddr[7:4];
  wire [                 1:0] reg_field = s_apb_paddr[3:2];
  wire                        aligned = s_apb_paddr[1:0] == 2'b00;
  wire                        page_global = s_apb_paddr[11:8] == PAGE_GLOBAL;
  wire                        page_domain = s_apb_paddr[11:8] == PAGE_DOMAIN;
  wire                        page_count = s_apb_paddr[11:10] == REGION_COUNT;
  wire                        domain_ok = {1'b0, reg_domain} < P_NDOMAINS;
  wire                        count_domain_ok = {1'b0, s_apb_paddr[9:6]} < P_NDOMAINS;
  wire                        count_code_ok = s_apb_paddr[5:2] < NCNT_CODES;
  wire                        rekey_ok = {1'b0, s_apb_pwdata[DOM_W-1:0]} < P_NDOMAINS;
  wire                        full_strobe = s_apb_pstrb == 4'hf;

  assign cnt_domain = s_apb_paddr[9:6];
  assign cnt_code   = s_apb_paddr[5:2];

  // per-domain fields of the addressed domain
  reg     [L2_WAYS-1:0] sel_way_mask;
  reg     [QUOTA_W-1:0] sel_quota;
  reg                   sel_ct_enable;
  reg     [   DL_W-1:0] sel_ct_deadline;
  integer               sel_d;
  always @* begin
    sel_way_mask = {L2_WAYS{1'b0}};
    sel_quota = {QUOTA_W{1'b0}};
    sel_ct_enable = 1'b0;
    sel_ct_deadline = {DL_W{1'b0}};
    for (sel_d = 0; sel_d < NDOMAINS; sel_d = sel_d + 1) begin
      if (reg_domain == sel_d[DOM_W-1:0]) begin
        sel_way_mask = way_mask_reg[sel_d*L2_WAYS+:L2_WAYS];
        sel_quota = quota_reg[sel_d*QUOTA_W+:QUOTA_W];
        sel_ct_enable = ct_enable_reg[sel_d];
        sel_ct_deadline = ct_deadline_reg[sel_d*DL_W+:DL_W];
      end
    end
  end

  // key status, padded to sixteen domains
  wire [MAX_DOMAINS-1:0] key_valid_wide;
  wire [MAX_DOMAINS-1:0] rekey_pending_wide;

  genvar d;
  generate
    for (d = 0; d < MAX_DOMAINS; d = d + 1) begin : g_wide
      if (d < NDOMAINS) begin : g_present
        assign key_valid_wide[d] = key_valid[d];
        assign rekey_pending_wide[d] = rekey_pending_reg[d];
      end else begin : g_absent
        assign key_valid_wide[d] = 1'b0;
        assign rekey_pending_wide[d] = 1'b0;
      end
    end
  endgenerate

  // effective quota: values above the l1 size act as the l1 size
  wire [  QUOTA_W-1:0] new_quota = s_apb_pwdata[QUOTA_W-1:0];
  wire [  QUOTA_W-1:0] new_quota_eff = (new_quota > QUOTA_RESET) ? QUOTA_RESET : new_quota;
  wire [  QUOTA_W-1:0] old_quota_eff = (sel_quota > QUOTA_RESET) ? QUOTA_RESET : sel_quota;

  wire [`GCR_VA_W-1:0] head_va = fq_head[`GCR_FREC_VA];
  wire [    GPA_W-1:0] head_gpa = fq_head[`GCR_FREC_GPA];

  reg                  dec_mapped;
  reg                  dec_readonly;
  reg  [          2:0] dec_target;
  reg  [         31:0] dec_rdata;
  always @* begin
    dec_mapped = 1'b0;
    dec_readonly = 1'b1;
    dec_target = T_NONE;
    dec_rdata = 32'd0;
    if (page_global) begin
      dec_mapped = 1'b1;
      case (word)
        W_ID: dec_rdata = ID_VALUE;
        W_PARAM0: dec_rdata = PARAM0;
        W_PARAM1: dec_rdata = PARAM1;
        W_PARAM2: dec_rdata = PARAM2;
        W_VERSION: dec_rdata = VERSION_VALUE;
        W_FEATURES: dec_rdata = FEATURES_VALUE;
        W_IRQ_EN: begin
          dec_readonly = 1'b0;
          dec_target = T_IRQ_EN;
          dec_rdata = {31'd0, irq_en_reg};
        end
        W_FQ_STATUS: dec_rdata = {fq_overflow, 11'd0, fq_count};
        W_FQ_POP: begin
          dec_readonly = 1'b0;
          dec_target   = T_FQ_POP;
        end
        W_FQ_INFO: begin
          dec_rdata = {
            18'd0,
            fq_head[`GCR_FREC_IMPL],
            fq_head[`GCR_FREC_CAUSE],
            fq_head[`GCR_FREC_DOM],
            fq_head[`GCR_FREC_CORE]
          };
        end
        W_FQ_VA_LO: dec_rdata = head_va[WORD_W-1:0];
        W_FQ_VA_HI: dec_rdata = head_va[`GCR_VA_W-1:WORD_W];
        W_FQ_GPA_LO: dec_rdata = head_gpa[WORD_W-1:0];
        W_FQ_GPA_HI: dec_rdata = head_gpa[GPA_W-1:WORD_W];
        W_KEY_STATUS: dec_rdata = {rekey_pending_wide, key_valid_wide};
        W_REKEY: begin
          dec_readonly = 1'b0;
          dec_target   = T_REKEY;
        end
        default: dec_mapped = 1'b0;
      endcase
    end else if (page_domain) begin
      dec_mapped   = domain_ok;
      dec_readonly = 1'b0;
      case (reg_field)
        D_WAY_MASK: begin
          dec_target = T_WAY_MASK;
          dec_rdata[L2_WAYS-1:0] = sel_way_mask;
        end
        D_L1_QUOTA: begin
          dec_target = T_L1_QUOTA;
          dec_rdata[QUOTA_W-1:0] = sel_quota;
        end
        D_CT_CTRL: begin
          dec_target = T_CT_CTRL;
          dec_rdata  = {sel_ct_deadline, 15'd0, sel_ct_enable};
        end
        default: dec_mapped = 1'b0;
      endcase
    end else if (page_count) begin
      dec_mapped = count_domain_ok & count_code_ok;
      dec_rdata  = cnt_data;
    end
  end

  wire dec_error = !aligned || !dec_mapped
                   || (s_apb_pwrite && (dec_readonly || !full_strobe))
                   || (s_apb_pwrite && dec_target == T_REKEY && !rekey_ok);

  // captured access, answered in the next cycle
  reg req_reg;
  reg error_reg;
  reg [31:0] rdata_reg;
  reg [2:0] target_reg;
  reg [DOM_W-1:0] domain_reg;
  // only the fields of the target register are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] wdata_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg lower_reg;

  wire capture = s_apb_psel && !req_reg;
  wire complete = s_apb_psel && s_apb_penable && s_apb_pready;
  wire write_fire = complete && !error_reg && target_reg != T_NONE;

  always @(posedge clk) begin
    if (rst) begin
      req_reg <= 1'b0;
      error_reg <= 1'b0;
      target_reg <= T_NONE;
      rdata_reg <= 32'd0;
    end else if (capture) begin
      req_reg <= 1'b1;
      error_reg <= dec_error;
      target_reg <= s_apb_pwrite && !dec_error ? dec_target : T_NONE;
      rdata_reg <= s_apb_pwrite || dec_error ? 32'd0 : dec_rdata;
    end else if (complete || !s_apb_psel) begin
      req_reg <= 1'b0;
      target_reg <= T_NONE;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      domain_reg <= dec_target == T_REKEY ? s_apb_pwdata[DOM_W-1:0] : reg_domain;
      wdata_reg  <= s_apb_pwdata;
      lower_reg  <= new_quota_eff < old_quota_eff;
    end
  end

  assign s_apb_pready  = !rst && req_reg;
  assign s_apb_prdata  = rdata_reg;
  assign s_apb_pslverr = s_apb_pready && error_reg;

  // register writes
  wire [NDOMAINS-1:0] flush_request;
  wire [NDOMAINS-1:0] rekey_request;

  always @(posedge clk) begin
    if (rst) begin
      irq_en_reg <= 1'b0;
    end else if (write_fire && target_reg == T_IRQ_EN) begin
      irq_en_reg <= wdata_reg[0];
    end
  end

  assign fq_pop = write_fire && target_reg == T_FQ_POP && wdata_reg[0];

  generate
    for (d = 0; d < NDOMAINS; d = d + 1) begin : g_domain
      localparam [DOM_W-1:0] DOMAIN = d;
      wire hit = write_fire && domain_reg == DOMAIN;

      always @(posedge clk) begin
        if (rst) begin
          way_mask_reg[d*L2_WAYS+:L2_WAYS] <= {L2_WAYS{1'b1}};
          quota_reg[d*QUOTA_W+:QUOTA_W] <= QUOTA_RESET;
          ct_enable_reg[d] <= 1'b0;
          ct_deadline_reg[d*DL_W+:DL_W] <= {DL_W{1'b0}};
        end else if (hit) begin
          if (target_reg == T_WAY_MASK) begin
            way_mask_reg[d*L2_WAYS+:L2_WAYS] <= wdata_reg[L2_WAYS-1:0];
          end
          if (target_reg == T_L1_QUOTA) begin
            quota_reg[d*QUOTA_W+:QUOTA_W] <= wdata_reg[QUOTA_W-1:0];
          end
          if (target_reg == T_CT_CTRL) begin
            ct_enable_reg[d] <= wdata_reg[0];
            ct_deadline_reg[d*DL_W+:DL_W] <= wdata_reg[31:16];
          end
        end
      end

      assign flush_request[d] = hit && (target_reg == T_WAY_MASK
                                        || (target_reg == T_L1_QUOTA && lower_reg));
      assign rekey_request[d] = hit && target_reg == T_REKEY;
    end
  endgenerate

  assign way_mask    = way_mask_reg;
  assign quota       = quota_reg;
  assign ct_enable   = ct_enable_reg;
  assign ct_deadline = ct_deadline_reg;

  // domain flush: the presented vector stays stable, later requests wait beside it.
  // a request for a domain already presented and not yet taken is covered by that flush.
  reg                 dflush_valid_reg;
  reg  [NDOMAINS-1:0] dflush_domains_reg;
  reg  [NDOMAINS-1:0] dflush_waiting_reg;

  wire                dflush_fire = dflush_valid_reg && dflush_ready;
  wire [NDOMAINS-1:0] dflush_next = dflush_waiting_reg | flush_request;

  always @(posedge clk) begin
    if (rst) begin
      dflush_valid_reg   <= 1'b0;
      dflush_domains_reg <= {NDOMAINS{1'b0}};
      dflush_waiting_reg <= {NDOMAINS{1'b0}};
    end else if (!dflush_valid_reg || dflush_fire) begin
      dflush_valid_reg   <= |dflush_next;
      dflush_domains_reg <= dflush_next;
      dflush_waiting_reg <= {NDOMAINS{1'b0}};
    end else begin
      dflush_waiting_reg <= dflush_next & ~dflush_domains_reg;
    end
  end

  assign dflush_valid   = dflush_valid_reg;
  assign dflush_domains = dflush_domains_reg;

  // rekey: one started at a time, lowest pending domain first
  reg                 rekey_valid_reg;
  reg     [DOM_W-1:0] rekey_domain_reg;
  reg                 rekey_busy_reg;

  wire                rekey_fire = rekey_valid_reg && rekey_ready;
  wire                switch_fire = switch_valid && switch_ready;

  // A rekey waits for every initial key, because the key table takes no request while it
  // draws them and a domain picked earlier would pass over lower domains written meanwhile.
  reg     [DOM_W-1:0] rekey_first;
  integer             rk_d;
  always @* begin
    rekey_first = {DOM_W{1'b0}};
    for (rk_d = NDOMAINS - 1; rk_d >= 0; rk_d = rk_d - 1) begin
      if (rekey_pending_reg[rk_d]) begin
        rekey_first = rk_d[DOM_W-1:0];
      end
    end
  end

  wire rekey_start = !rekey_valid_reg && !rekey_busy_reg && &key_valid && |rekey_pending_reg;

  wire [NDOMAINS-1:0] switch_clear;

  generate
    for (d = 0; d < NDOMAINS; d = d + 1) begin : g_switch
      localparam [DOM_W-1:0] DOMAIN = d;
      assign switch_clear[d] = switch_fire && switch_domain == DOMAIN;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      rekey_pending_reg <= {NDOMAINS{1'b0}};
      rekey_valid_reg <= 1'b0;
      rekey_domain_reg <= {DOM_W{1'b0}};
      rekey_busy_reg <= 1'b0;
    end else begin
      rekey_pending_reg <= (rekey_pending_reg | rekey_request) & ~switch_clear;
      if (rekey_fire) begin
        rekey_valid_reg <= 1'b0;
        rekey_busy_reg  <= 1'b1;
      end else if (rekey_start) begin
        rekey_valid_reg  <= 1'b1;
        rekey_domain_reg <= rekey_first;
      end
      if (switch_fire) begin
        rekey_busy_reg <= 1'b0;
      end
    end
  end

  assign rekey_valid  = rekey_valid_reg;
  assign rekey_domain = rekey_domain_reg;

  // fault queue
  gcr_csr_fq #(
      .NL1(NL1)
  ) u_fq (
      .clk        (clk),
      .rst        (rst),
      .fault_valid(fault_valid),
      .fault_rec  (fault_rec),
      .pop        (fq_pop),
      .head       (fq_head),
      .count      (fq_count),
      .overflow   (fq_overflow)
  );

  assign irq = irq_en_reg && fq_count != 5'd0;

  // counters
  genvar l;
  generate
    for (l = 0; l < NL1; l = l + 1) begin : g_wfault
      // only the domain field is counted here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REC_W-1:0] rec = fault_rec[l*REC_W+:REC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign wfault_domain[l*DOM_W+:DOM_W] = rec[`GCR_FREC_DOM];
    end
  endgenerate

  gcr_csr_cnt #(
      .NCORES  (NCORES),
      .NWALKERS(NWALKERS),
      .NDOMAINS(NDOMAINS)
  ) u_cnt (
      .clk                (clk),
      .rst                (rst),
      .stat_lookup        (stat_lookup),
      .stat_hit           (stat_hit),
      .stat_retry         (stat_retry),
      .stat_domain        (stat_domain),
      .stat_drop          (stat_drop),
      .stat_drop_domain   (stat_drop_domain),
      .stat_walk          (stat_walk),
      .stat_walk_domain   (stat_walk_domain),
      .stat_pte           (stat_pte),
      .stat_pte_domain    (stat_pte_domain),
      .stat_adwrite       (stat_adwrite),
      .stat_adwrite_domain(stat_adwrite_domain),
      .stat_adretry       (stat_adretry),
      .stat_adretry_domain(stat_adretry_domain),
      .wfault_valid       (fault_valid),
      .wfault_domain      (wfault_domain),
      .overrun_valid      (overrun_valid),
      .overrun_domain     (overrun_domain),
      .stat_fence         (stat_fence),
      .stat_fence_domain  (stat_fence_domain),
      .rd_domain          (cnt_domain),
      .rd_code            (cnt_code),
      .rd_data            (cnt_data)
  );

endmodule
