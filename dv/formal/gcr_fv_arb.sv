`include "gcr_defs.vh"

module gcr_fv_arb #(
    parameter NCORES   = 1,
    parameter NDOMAINS = 4
) (
    input wire clk,
    input wire rst,
    input wire [NCORES-1:0] s_xlat_valid,
    input wire [NCORES*`GCR_ACC_W-1:0] s_xlat_access,
    input wire [2*NCORES-1:0] m_l1req_ready,
    input wire [2*NCORES-1:0] s_l1rsp_valid,
    input wire [2*NCORES*`GCR_XRSP_W-1:0] s_l1rsp,
    input wire [2*NCORES-1:0] s_l1rsp_release,
    input wire [NCORES-1:0] m_xlat_rsp_ready,
    input wire [4*NCORES-1:0] s_l2req_valid,
    input wire [4*NCORES*`GCR_L2REQ_W-1:0] s_l2req,
    input wire [`GCR_NBANKS-1:0] m_bank_ready,
    input wire [`GCR_NBANKS-1:0] s_bout_valid,
    input wire [`GCR_NBANKS*`GCR_L2RSP_W-1:0] s_bout_rsp,
    input wire [`GCR_NBANKS*4*NCORES-1:0] s_bout_waiters,
    input wire [`GCR_NBANKS-1:0] s_wake_valid,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] s_wake_domain
);

  localparam NREQ = 4 * NCORES;
  localparam NBANKS = `GCR_NBANKS;
  localparam REQ_W = `GCR_L2REQ_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam BANK_W = `GCR_BANK_W;
  localparam COUNT_W = 8;

  wire [NCORES-1:0] s_xlat_ready;
  wire [2*NCORES-1:0] m_l1req_valid;
  wire [2*NCORES-1:0] s_l1rsp_ready;
  wire [2*NCORES-1:0] s_l1rsp_offered;
  wire [2*NCORES-1:0] s_l1rsp_blocked;
  wire [NCORES-1:0] m_xlat_rsp_valid;
  wire [NCORES*`GCR_XRSP_W-1:0] m_xlat_rsp;
  wire [NREQ-1:0] s_l2req_ready;
  wire [NBANKS-1:0] m_bank_valid;
  wire [NBANKS*REQ_W-1:0] m_bank_req;
  wire [NBANKS*NREQ-1:0] s_bout_taken;
  wire [NBANKS-1:0] m_wake_valid;
  wire [NBANKS*DOM_W-1:0] m_wake_domain;
  wire [2*NCORES-1:0] m_l2rsp_valid;
  wire [2*NCORES-1:0] m_l2rsp_mshr;
  wire [2*NCORES*`GCR_L2RSP_W-1:0] m_l2rsp;

  gcr_arb #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS)
  ) u_arb (
      .clk             (clk),
      .rst             (rst),
      .s_xlat_valid    (s_xlat_valid),
      .s_xlat_ready    (s_xlat_ready),
      .s_xlat_access   (s_xlat_access),
      .m_l1req_valid   (m_l1req_valid),
      .m_l1req_ready   (m_l1req_ready),
      .s_l1rsp_valid   (s_l1rsp_valid),
      .s_l1rsp_ready   (s_l1rsp_ready),
      .s_l1rsp         (s_l1rsp),
      .s_l1rsp_release (s_l1rsp_release),
      .s_l1rsp_offered (s_l1rsp_offered),
      .s_l1rsp_blocked (s_l1rsp_blocked),
      .m_xlat_rsp_valid(m_xlat_rsp_valid),
      .m_xlat_rsp_ready(m_xlat_rsp_ready),
      .m_xlat_rsp      (m_xlat_rsp),
      .s_l2req_valid   (s_l2req_valid),
      .s_l2req_ready   (s_l2req_ready),
      .s_l2req         (s_l2req),
      .m_bank_valid    (m_bank_valid),
      .m_bank_ready    (m_bank_ready),
      .m_bank_req      (m_bank_req),
      .s_bout_valid    (s_bout_valid),
      .s_bout_rsp      (s_bout_rsp),
      .s_bout_waiters  (s_bout_waiters),
      .s_bout_taken    (s_bout_taken),
      .s_wake_valid    (s_wake_valid),
      .s_wake_domain   (s_wake_domain),
      .m_wake_valid    (m_wake_valid),
      .m_wake_domain   (m_wake_domain),
      .m_l2rsp_valid   (m_l2rsp_valid),
      .m_l2rsp_mshr    (m_l2rsp_mshr),
      .m_l2rsp         (m_l2rsp)
  );

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) begin
      assume (rst);
    end
  end

  // MSHR requests: an MSHR holds its request until granted (valid/ready rule of the
  // interface specification, MSHR request channel of the L1), and names a domain below
  // NDOMAINS. Only the bank and domain fields steer the grant, so only they are held here.
  wire [NREQ*BANK_W-1:0] req_bank;
  wire [NREQ*DOM_W-1:0] req_domain;
  reg [NREQ-1:0] held_valid;
  reg [NREQ*BANK_W-1:0] held_bank;
  reg [NREQ*DOM_W-1:0] held_domain;

  genvar r;
  generate
    for (r = 0; r < NREQ; r = r + 1) begin : g_req
      wire [REQ_W-1:0] req_word = s_l2req[r*REQ_W+:REQ_W];

      assign req_bank[r*BANK_W+:BANK_W] = req_word[`GCR_L2REQ_BANK];
      assign req_domain[r*DOM_W+:DOM_W] = req_word[`GCR_CTX_DOM];

      always @(posedge clk) begin
        held_valid[r] <= !rst && s_l2req_valid[r] && !s_l2req_ready[r];
        held_bank[r*BANK_W+:BANK_W] <= req_bank[r*BANK_W+:BANK_W];
        held_domain[r*DOM_W+:DOM_W] <= req_domain[r*DOM_W+:DOM_W];
      end

      always @(*) begin
        if (!rst) begin
          if (s_l2req_valid[r]) begin
            assume (req_domain[r*DOM_W+:DOM_W] < NDOMAINS);
          end
          if (held_valid[r]) begin
            assume (s_l2req_valid[r]);
            assume (req_bank[r*BANK_W+:BANK_W] == held_bank[r*BANK_W+:BANK_W]);
            assume (req_domain[r*DOM_W+:DOM_W] == held_domain[r*DOM_W+:DOM_W]);
          end
        end
      end
    end
  endgenerate

  // L1 responses: a response that the core port offered and the core did not take stays
  // with a stable word (valid/ready rule), while one passed over for the other L1 may
  // change. The two L1s of a core never offer a release in one cycle (constant-time mode
  // of the interface specification). A release that is not blocked is the word at the core
  // port.
  localparam XRSP_W = `GCR_XRSP_W;

  genvar c;
  genvar t;
  generate
    for (c = 0; c < NCORES; c = c + 1) begin : g_core
      wire [1:0] offered = s_l1rsp_offered[2*c+:2];
      wire [XRSP_W-1:0] offered_word = offered[1] ? s_l1rsp[(2*c+1)*XRSP_W+:XRSP_W]
                                                  : s_l1rsp[2*c*XRSP_W+:XRSP_W];

      always @(*) begin
        if (!rst) begin
          assume (!(&(s_l1rsp_valid[2*c+:2] & s_l1rsp_release[2*c+:2])));
        end
      end

      // one L1 at a time at the core port, and the port shows the one offered
      always @(posedge clk) begin
        if (!first && !rst) begin
          assert (!(&offered));
          assert ((|offered) == m_xlat_rsp_valid[c]);
          if (|offered) begin
            assert (m_xlat_rsp[c*XRSP_W+:XRSP_W] == offered_word);
          end
        end
      end

      for (t = 0; t < 2; t = t + 1) begin : g_tlb
        wire valid = s_l1rsp_valid[2*c+t];
        wire [XRSP_W-1:0] word = s_l1rsp[(2*c+t)*XRSP_W+:XRSP_W];
        reg kept;
        reg [XRSP_W-1:0] kept_word;

        always @(posedge clk) begin
          kept      <= !rst && valid && s_l1rsp_offered[2*c+t] && !s_l1rsp_ready[2*c+t];
          kept_word <= word;
        end

        always @(*) begin
          if (!rst && kept) begin
            assume (valid);
            assume (word == kept_word);
          end
        end

        always @(posedge clk) begin
          if (!first && !rst) begin
            // offered only with a response, taken only when offered and the core takes it
            if (s_l1rsp_offered[2*c+t]) begin
              assert (valid);
            end
            assert ((valid && s_l1rsp_ready[2*c+t]) ==
                    (s_l1rsp_offered[2*c+t] && m_xlat_rsp_ready[c]));

            // a response the core refused is offered again, and a blocked one is not
            if (kept) begin
              assert (s_l1rsp_offered[2*c+t]);
            end
            if (s_l1rsp_blocked[2*c+t]) begin
              assert (!s_l1rsp_offered[2*c+t]);
            end

            if (valid && s_l1rsp_release[2*c+t] && !s_l1rsp_blocked[2*c+t]) begin
              assert (s_l1rsp_offered[2*c+t]);
              assert (m_xlat_rsp_valid[c]);
              assert (m_xlat_rsp[c*XRSP_W+:XRSP_W] == word);
              assert (s_l1rsp_ready[2*c+t] == m_xlat_rsp_ready[c]);
            end
          end
        end
      end
    end
  endgenerate

  // Per bank, a waiting domain sees at most NDOMAINS-1 grants to other domains before its
  // own, and a waiting MSHR at most NREQ-1 grants to other MSHRs of its domain.
  genvar b;
  genvar d;
  genvar o;
  generate
    for (b = 0; b < NBANKS; b = b + 1) begin : g_bank
      wire [NREQ-1:0] member;
      wire [NREQ-1:0] granted;
      wire take = |granted;
      reg [DOM_W-1:0] granted_domain;
      integer k;

      for (r = 0; r < NREQ; r = r + 1) begin : g_member
        assign member[r] = s_l2req_valid[r] && req_bank[r*BANK_W+:BANK_W] == b;
        assign granted[r] = s_l2req_ready[r] && member[r];
      end

      always @(*) begin
        granted_domain = {DOM_W{1'b0}};
        for (k = 0; k < NREQ; k = k + 1) begin
          if (granted[k]) begin
            granted_domain = granted_domain | req_domain[k*DOM_W+:DOM_W];
          end
        end
      end

      // the granted request reaches the bank input register whole, access fields included
      reg [REQ_W-1:0] granted_req;
      reg loaded;
      reg [REQ_W-1:0] loaded_req;

      always @(*) begin
        granted_req = {REQ_W{1'b0}};
        for (k = 0; k < NREQ; k = k + 1) begin
          if (granted[k]) begin
            granted_req = granted_req | s_l2req[k*REQ_W+:REQ_W];
          end
        end
      end

      always @(posedge clk) begin
        loaded <= !rst && take;
        loaded_req <= granted_req;
      end

      always @(posedge clk) begin
        if (!first && !rst && loaded) begin
          assert (m_bank_valid[b] && m_bank_req[b*REQ_W+:REQ_W] == loaded_req);
        end
      end

      for (d = 0; d < NDOMAINS; d = d + 1) begin : g_domain
        wire [NREQ-1:0] own;
        reg [COUNT_W-1:0] passed;

        for (r = 0; r < NREQ; r = r + 1) begin : g_own
          assign own[r] = member[r] && req_domain[r*DOM_W+:DOM_W] == d;
        end

        always @(posedge clk) begin
          if (rst || !(|own) || (|(granted & own))) begin
            passed <= {COUNT_W{1'b0}};
          end else if (take) begin
            passed <= passed + 1'b1;
          end
        end

        always @(posedge clk) begin
          if (!first && !rst) begin
            assert (passed <= NDOMAINS - 1);
            if (passed == NDOMAINS - 1 && (|own) && take) begin
              assert (|(granted & own));
            end
          end
        end
      end

      for (r = 0; r < NREQ; r = r + 1) begin : g_mshr
        reg [COUNT_W-1:0] passed;
        wire [NREQ-1:0] same;

        for (o = 0; o < NREQ; o = o + 1) begin : g_same
          assign same[o] = member[o] && req_domain[o*DOM_W+:DOM_W] == req_domain[r*DOM_W+:DOM_W];
        end

        always @(posedge clk) begin
          if (rst || !member[r] || granted[r]) begin
            passed <= {COUNT_W{1'b0}};
          end else if (|(granted & same)) begin
            passed <= passed + 1'b1;
          end
        end

        always @(posedge clk) begin
          if (!first && !rst) begin
            assert (passed <= NREQ - 1);
          end
        end
      end
    end
  endgenerate

endmodule
