`include "gcr_defs.vh"

module gcr_arb #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16
) (
    input wire clk,
    input wire rst,

    // request steering, l1 index = 2*core + tlb (tlb 0 fetch, 1 data)
    input  wire [           NCORES-1:0] s_xlat_valid,
    output wire [           NCORES-1:0] s_xlat_ready,
    input  wire [NCORES*`GCR_ACC_W-1:0] s_xlat_access,
    output wire [         2*NCORES-1:0] m_l1req_valid,
    input  wire [         2*NCORES-1:0] m_l1req_ready,

    // per-core response merge
    input  wire [            2*NCORES-1:0] s_l1rsp_valid,
    output wire [            2*NCORES-1:0] s_l1rsp_ready,
    input  wire [2*NCORES*`GCR_XRSP_W-1:0] s_l1rsp,
    input  wire [            2*NCORES-1:0] s_l1rsp_release,
    output wire [            2*NCORES-1:0] s_l1rsp_offered,
    output wire [            2*NCORES-1:0] s_l1rsp_blocked,
    output wire [              NCORES-1:0] m_xlat_rsp_valid,
    input  wire [              NCORES-1:0] m_xlat_rsp_ready,
    output wire [  NCORES*`GCR_XRSP_W-1:0] m_xlat_rsp,

    // mshr requests, requester index = source id {core, tlb, mshr}
    input  wire [             4*NCORES-1:0] s_l2req_valid,
    output wire [             4*NCORES-1:0] s_l2req_ready,
    input  wire [4*NCORES*`GCR_L2REQ_W-1:0] s_l2req,

    // bank input registers
    output wire [             `GCR_NBANKS-1:0] m_bank_valid,
    input  wire [             `GCR_NBANKS-1:0] m_bank_ready,
    output wire [`GCR_NBANKS*`GCR_L2REQ_W-1:0] m_bank_req,

    // bank output queue heads
    input  wire [             `GCR_NBANKS-1:0] s_bout_valid,
    input  wire [`GCR_NBANKS*`GCR_L2RSP_W-1:0] s_bout_rsp,
    input  wire [    `GCR_NBANKS*4*NCORES-1:0] s_bout_waiters,
    output wire [    `GCR_NBANKS*4*NCORES-1:0] s_bout_taken,

    // wake-ups, registered and broadcast to every l1
    input  wire [           `GCR_NBANKS-1:0] s_wake_valid,
    input  wire [`GCR_NBANKS*`GCR_DOM_W-1:0] s_wake_domain,
    output wire [           `GCR_NBANKS-1:0] m_wake_valid,
    output wire [`GCR_NBANKS*`GCR_DOM_W-1:0] m_wake_domain,

    // l2 responses to the l1s
    output wire [             2*NCORES-1:0] m_l2rsp_valid,
    output wire [             2*NCORES-1:0] m_l2rsp_mshr,
    output wire [2*NCORES*`GCR_L2RSP_W-1:0] m_l2rsp
);

  localparam NL1 = 2 * NCORES;
  localparam NREQ = 4 * NCORES;
  localparam NBANKS = `GCR_NBANKS;
  localparam REQ_W = `GCR_L2REQ_W;
  localparam RSP_W = `GCR_L2RSP_W;
  localparam XRSP_W = `GCR_XRSP_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam ACC_W = `GCR_ACC_W;
  localparam REQ_IDX_W = $clog2(NREQ);

  genvar core;
  genvar l1;
  genvar bank;
  genvar domain;
  genvar requester;
  genvar bit_index;

  // steering by access type
  generate
    for (core = 0; core < NCORES; core = core + 1) begin : g_steer
      wire fetch = s_xlat_access[core*ACC_W+:ACC_W] == `GCR_ACC_FETCH;

      assign m_l1req_valid[2*core] = s_xlat_valid[core] & fetch;
      assign m_l1req_valid[2*core+1] = s_xlat_valid[core] & ~fetch;
      assign s_xlat_ready[core] = ~rst & (fetch ? m_l1req_ready[2*core] : m_l1req_ready[2*core+1]);
    end
  endgenerate

  // per-core merge of the two l1 responses
  generate
    for (core = 0; core < NCORES; core = core + 1) begin : g_merge
      wire [1:0] valid = s_l1rsp_valid[2*core+:2];
      wire [1:0] releasing = valid & s_l1rsp_release[2*core+:2];
      wire data_side;
      wire fire;
      reg prefer_data_reg;
      reg hold_reg;
      reg side_reg;

      // A response offered and not taken stays on the port. Otherwise a constant-time release
      // goes first, and the two l1s take turns. Two releases of one core never meet.
      assign data_side = hold_reg ? side_reg
                       : (|releasing) ? releasing[1]
                       : valid[1] & (~valid[0] | prefer_data_reg);
      assign fire = m_xlat_rsp_valid[core] & m_xlat_rsp_ready[core];

      always @(posedge clk) begin
        if (rst) begin
          prefer_data_reg <= 1'b0;
          hold_reg        <= 1'b0;
          side_reg        <= 1'b0;
        end else begin
          if (fire) begin
            prefer_data_reg <= ~data_side;
          end
          hold_reg <= m_xlat_rsp_valid[core] & ~m_xlat_rsp_ready[core];
          side_reg <= data_side;
        end
      end

      assign m_xlat_rsp_valid[core] = ~rst & (|valid);
      assign m_xlat_rsp[core*XRSP_W+:XRSP_W] =
          data_side ? s_l1rsp[(2*core+1)*XRSP_W+:XRSP_W] : s_l1rsp[2*core*XRSP_W+:XRSP_W];
      assign s_l1rsp_ready[2*core] = ~rst & m_xlat_rsp_ready[core] & ~data_side;
      assign s_l1rsp_ready[2*core+1] = ~rst & m_xlat_rsp_ready[core] & data_side;
      assign s_l1rsp_offered[2*core] = ~rst & valid[0] & ~data_side;
      assign s_l1rsp_offered[2*core+1] = ~rst & valid[1] & data_side;
      assign s_l1rsp_blocked[2*core] = hold_reg & side_reg;
      assign s_l1rsp_blocked[2*core+1] = hold_reg & ~side_reg;
    end
  endgenerate

  // request fields, decoded once for every bank
  wire [  NBANKS*NREQ-1:0] bank_members;
  wire [NDOMAINS*NREQ-1:0] domain_members;

  generate
    for (requester = 0; requester < NREQ; requester = requester + 1) begin : g_decode
      // only the bank and domain fields steer the grant
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REQ_W-1:0] req = s_l2req[requester*REQ_W+:REQ_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`GCR_BANK_W-1:0] req_bank = req[`GCR_L2REQ_BANK];
      wire [DOM_W-1:0] req_domain = req[`GCR_CTX_DOM];

      for (bank = 0; bank < NBANKS; bank = bank + 1) begin : g_bank
        localparam [`GCR_BANK_W-1:0] BANK = bank;
        assign bank_members[bank*NREQ+requester] = s_l2req_valid[requester] & (req_bank == BANK);
      end

      for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_domain
        localparam [DOM_W-1:0] DOMAIN = domain;
        assign domain_members[domain*NREQ+requester] = req_domain == DOMAIN;
      end
    end
  endgenerate

  // per-bank grant: domain round robin, then mshr round robin in that domain
  wire [NBANKS*NREQ-1:0] grants;

  generate
    for (bank = 0; bank < NBANKS; bank = bank + 1) begin : g_grant
      wire [NREQ-1:0] pending = bank_members[bank*NREQ+:NREQ];
      wire [NDOMAINS-1:0] domain_pending;
      wire [NDOMAINS-1:0] domain_grant;
      wire [NDOMAINS-1:0] domain_above;
      // the mshr pointer is kept as an index, so its mask output stays open
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NREQ-1:0] mshr_above;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NREQ-1:0] chosen;
      wire [NREQ-1:0] mshr_mask;
      wire [NREQ-1:0] mshr_grant;
      wire [REQ_IDX_W-1:0] grant_index;
      wire accept;
      wire take;
      reg [REQ_IDX_W-1:0] last_chosen;
      reg [REQ_W-1:0] granted_req;
      reg [NDOMAINS-1:0] domain_mask_reg;
      reg [NDOMAINS*REQ_IDX_W-1:0] mshr_last_reg;
      reg bank_valid_reg;
      reg [REQ_W-1:0] bank_req_reg;
      integer d;
      integer r;
      integer u;

      // domains with a request for this bank
      for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_pending
        assign domain_pending[domain] = |(pending & domain_members[domain*NREQ+:NREQ]);
      end

      gcr_rr #(
          .N(NDOMAINS)
      ) u_domain_rr (
          .req        (domain_pending),
          .mask       (domain_mask_reg),
          .grant      (domain_grant),
          .grant_above(domain_above)
      );

      // requests and round-robin pointer of the chosen domain
      always @* begin
        last_chosen = {REQ_IDX_W{1'b0}};
        for (d = 0; d < NDOMAINS; d = d + 1) begin
          last_chosen = last_chosen | ({REQ_IDX_W{domain_grant[d]}} & mshr_last_reg[d*REQ_IDX_W+:REQ_IDX_W]);
        end
      end

      for (requester = 0; requester < NREQ; requester = requester + 1) begin : g_requester
        localparam [REQ_IDX_W-1:0] INDEX = requester;
        wire [NDOMAINS-1:0] own_domain;

        for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_own
          assign own_domain[domain] = domain_members[domain*NREQ+requester];
        end

        assign chosen[requester] = pending[requester] & |(own_domain & domain_grant);

        if (requester == 0) begin : g_first
          assign mshr_mask[requester] = 1'b0;
        end else begin : g_later
          assign mshr_mask[requester] = INDEX > last_chosen;
        end
      end

      gcr_rr #(
          .N(NREQ)
      ) u_mshr_rr (
          .req        (chosen),
          .mask       (mshr_mask),
          .grant      (mshr_grant),
          .grant_above(mshr_above)
      );

      for (bit_index = 0; bit_index < REQ_IDX_W; bit_index = bit_index + 1) begin : g_encode
        wire [NREQ-1:0] index_has_bit;

        for (requester = 0; requester < NREQ; requester = requester + 1) begin : g_has_bit
          assign index_has_bit[requester] = ((requester >> bit_index) & 1) != 0;
        end

        assign grant_index[bit_index] = |(mshr_grant & index_has_bit);
      end

      // load the bank input register when it is empty or being taken
      assign accept = ~bank_valid_reg | m_bank_ready[bank];
      assign take = ~rst & accept & (|domain_pending);
      assign grants[bank*NREQ+:NREQ] = mshr_grant & {NREQ{take}};

      always @* begin
        granted_req = {REQ_W{1'b0}};
        for (r = 0; r < NREQ; r = r + 1) begin
          granted_req = granted_req | ({REQ_W{mshr_grant[r]}} & s_l2req[r*REQ_W+:REQ_W]);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          bank_valid_reg  <= 1'b0;
          domain_mask_reg <= {NDOMAINS{1'b1}};
          mshr_last_reg   <= {NDOMAINS * REQ_IDX_W{1'b0}};
        end else begin
          if (take) begin
            bank_valid_reg  <= 1'b1;
            domain_mask_reg <= domain_above;
            for (u = 0; u < NDOMAINS; u = u + 1) begin
              if (domain_grant[u]) begin
                mshr_last_reg[u*REQ_IDX_W+:REQ_IDX_W] <= grant_index;
              end
            end
          end else if (m_bank_ready[bank]) begin
            bank_valid_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (take) begin
          bank_req_reg <= granted_req;
        end
      end

      assign m_bank_valid[bank] = bank_valid_reg;
      assign m_bank_req[bank*REQ_W+:REQ_W] = bank_req_reg;
    end
  endgenerate

  generate
    for (requester = 0; requester < NREQ; requester = requester + 1) begin : g_ready
      wire [NBANKS-1:0] granted_by;

      for (bank = 0; bank < NBANKS; bank = bank + 1) begin : g_bank
        assign granted_by[bank] = grants[bank*NREQ+requester];
      end

      assign s_l2req_ready[requester] = |granted_by;
    end
  endgenerate

  // response return, one bank head per l1 and cycle
  generate
    for (l1 = 0; l1 < NL1; l1 = l1 + 1) begin : g_return
      wire [NBANKS-1:0] waiter0;
      wire [NBANKS-1:0] waiter1;
      wire [NBANKS-1:0] candidate;
      wire [NBANKS-1:0] bank_grant;
      wire [NBANKS-1:0] bank_above;
      wire first_mshr;
      wire deliver;
      reg [RSP_W-1:0] chosen_rsp;
      reg [NBANKS-1:0] bank_mask_reg;
      reg valid_reg;
      reg mshr_reg;
      reg [RSP_W-1:0] rsp_reg;
      integer b;

      for (bank = 0; bank < NBANKS; bank = bank + 1) begin : g_bank
        assign waiter0[bank] = s_bout_valid[bank] & s_bout_waiters[bank*NREQ+2*l1];
        assign waiter1[bank] = s_bout_valid[bank] & s_bout_waiters[bank*NREQ+2*l1+1];
        assign s_bout_taken[bank*NREQ+2*l1] = ~rst & bank_grant[bank] & first_mshr;
        assign s_bout_taken[bank*NREQ+2*l1+1] = ~rst & bank_grant[bank] & ~first_mshr;
      end

      assign candidate = waiter0 | waiter1;

      gcr_rr #(
          .N(NBANKS)
      ) u_bank_rr (
          .req        (candidate),
          .mask       (bank_mask_reg),
          .grant      (bank_grant),
          .grant_above(bank_above)
      );

      // Mshr 0 goes first. When both bits of this l1 sit in one head, no other bank can
      // hold a response for it, so the second bit follows in the next cycle.
      assign first_mshr = |(bank_grant & waiter0);
      assign deliver = ~rst & (|candidate);

      always @* begin
        chosen_rsp = {RSP_W{1'b0}};
        for (b = 0; b < NBANKS; b = b + 1) begin
          chosen_rsp = chosen_rsp | ({RSP_W{bank_grant[b]}} & s_bout_rsp[b*RSP_W+:RSP_W]);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
          bank_mask_reg <= {NBANKS{1'b1}};
        end else begin
          valid_reg <= deliver;
          if (deliver) begin
            bank_mask_reg <= bank_above;
          end
        end
      end

      always @(posedge clk) begin
        if (deliver) begin
          mshr_reg <= ~first_mshr;
          rsp_reg  <= chosen_rsp;
        end
      end

      assign m_l2rsp_valid[l1] = valid_reg;
      assign m_l2rsp_mshr[l1] = mshr_reg;
      assign m_l2rsp[l1*RSP_W+:RSP_W] = rsp_reg;
    end
  endgenerate

  // wake-ups
  reg [NBANKS-1:0] wake_valid_reg;
  reg [NBANKS*DOM_W-1:0] wake_domain_reg;

  always @(posedge clk) begin
    if (rst) begin
      wake_valid_reg <= {NBANKS{1'b0}};
    end else begin
      wake_valid_reg <= s_wake_valid;
    end
  end

  always @(posedge clk) begin
    wake_domain_reg <= s_wake_domain;
  end

  assign m_wake_valid  = wake_valid_reg;
  assign m_wake_domain = wake_domain_reg;

endmodule
