`include "gcr_defs.vh"

module gcr_walloc #(
    parameter NWALKERS = 6,
    parameter NDOMAINS = 16
) (
    input wire clk,
    input wire rst,

    // miss entries of every bank, bank-major
    input  wire [            `GCR_NBANKS*`GCR_MISS_ENTRIES-1:0] entry_queued,
    input  wire [ `GCR_NBANKS*`GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] entry_ctx,
    input  wire [            `GCR_NBANKS*`GCR_MISS_ENTRIES-1:0] entry_ct,
    input  wire [`GCR_NBANKS*`GCR_MISS_ENTRIES*`GCR_PACC_W-1:0] entry_pacc,
    output wire [                              `GCR_NBANKS-1:0] grant_valid,
    output wire [                            `GCR_MENTRY_W-1:0] grant_entry,

    // walk requests
    output wire [            NWALKERS-1:0] m_walk_valid,
    input  wire [            NWALKERS-1:0] m_walk_ready,
    output wire [NWALKERS*`GCR_WREQ_W-1:0] m_walk_req
);

  localparam BANKS = `GCR_NBANKS;
  localparam BANK_W = `GCR_BANK_W;
  localparam ENTRIES = `GCR_MISS_ENTRIES;
  localparam ENTRY_W = `GCR_MENTRY_W;
  localparam SLOTS = BANKS * ENTRIES;
  localparam CTX_W = `GCR_CTX_W;
  localparam PACC_W = `GCR_PACC_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam WREQ_W = `GCR_WREQ_W;
  localparam WALKER_W = (NWALKERS > 1) ? $clog2(NWALKERS) : 1;

  // queued slots by domain
  wire [SLOTS*NDOMAINS-1:0] slot_domain;
  wire [   SLOTS*DOM_W-1:0] slot_owner;
  reg  [      NDOMAINS-1:0] domain_req;

  genvar g;
  genvar h;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      // only the domain field is used here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CTX_W-1:0] ctx = entry_ctx[g*CTX_W+:CTX_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign slot_owner[g*DOM_W+:DOM_W] = ctx[`GCR_CTX_DOM];

      for (h = 0; h < NDOMAINS; h = h + 1) begin : g_domain
        localparam [DOM_W-1:0] DOMAIN = h;

        assign slot_domain[g*NDOMAINS+h] = entry_queued[g] && (ctx[`GCR_CTX_DOM] == DOMAIN);
      end
    end
  endgenerate

  integer p;
  integer d;

  always @* begin
    domain_req = {NDOMAINS{1'b0}};
    for (p = 0; p < SLOTS; p = p + 1) begin
      for (d = 0; d < NDOMAINS; d = d + 1) begin
        domain_req[d] = domain_req[d] | slot_domain[p*NDOMAINS+d];
      end
    end
  end

  // round robin over domains, one pick ahead of the bank and entry choice
  reg  [NDOMAINS-1:0] domain_mask_reg;
  wire [NDOMAINS-1:0] domain_grant;
  wire [NDOMAINS-1:0] domain_above;
  // the walker pick is lowest first, so its next pointer is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NWALKERS-1:0] walker_above;
  /* verilator lint_on UNUSEDSIGNAL */

  gcr_rr #(
      .N(NDOMAINS)
  ) u_domain (
      .req        (domain_req),
      .mask       (domain_mask_reg),
      .grant      (domain_grant),
      .grant_above(domain_above)
  );

  reg [DOM_W-1:0] domain_index;
  integer c;

  always @* begin
    domain_index = {DOM_W{1'b0}};
    for (c = 0; c < NDOMAINS; c = c + 1) begin
      domain_index = domain_index | ({DOM_W{domain_grant[c]}} & c[DOM_W-1:0]);
    end
  end

  // The domain is picked a cycle before its bank and entry, which cuts the
  // loop from the miss tables through the allocator back into them. A pick
  // whose domain has no queued entry left when it is used issues nothing.
  reg                pick_valid_reg;
  reg [NDOMAINS-1:0] pick_hot_reg;
  reg [   DOM_W-1:0] pick_domain_reg;

  // then over the banks holding that domain's entries, pointer per domain
  reg [SLOTS-1:0] slot_chosen;
  reg [BANKS-1:0] bank_req;
  reg [BANKS-1:0] bank_mask_now;
  reg [NDOMAINS*BANKS-1:0] bank_mask_reg;
  integer q;
  integer b;
  integer r;

  always @* begin
    for (q = 0; q < SLOTS; q = q + 1) begin
      slot_chosen[q] = pick_valid_reg && entry_queued[q] &&
          (slot_owner[q*DOM_W+:DOM_W] == pick_domain_reg);
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_req[b] = |slot_chosen[b*ENTRIES+:ENTRIES];
    end
    bank_mask_now = {BANKS{1'b0}};
    for (r = 0; r < NDOMAINS; r = r + 1) begin
      bank_mask_now = bank_mask_now | ({BANKS{pick_hot_reg[r]}} & bank_mask_reg[r*BANKS+:BANKS]);
    end
  end

  wire [BANKS-1:0] bank_grant;
  wire [BANKS-1:0] bank_above;

  gcr_rr #(
      .N(BANKS)
  ) u_bank (
      .req        (bank_req),
      .mask       (bank_mask_now),
      .grant      (bank_grant),
      .grant_above(bank_above)
  );

  // then over that domain's entries in the bank, pointer per domain and bank
  reg [ENTRIES-1:0] entry_req;
  reg [ENTRIES-1:0] entry_mask_now;
  reg [BANKS*ENTRIES-1:0] entry_mask_pick;
  reg [NDOMAINS*BANKS*ENTRIES-1:0] entry_mask_reg;
  integer u;
  integer v;

  always @* begin
    entry_mask_pick = {BANKS * ENTRIES{1'b0}};
    for (v = 0; v < NDOMAINS; v = v + 1) begin
      entry_mask_pick = entry_mask_pick | ({BANKS * ENTRIES{pick_hot_reg[v]}} &
          entry_mask_reg[v*BANKS*ENTRIES+:BANKS*ENTRIES]);
    end
    entry_req = {ENTRIES{1'b0}};
    entry_mask_now = {ENTRIES{1'b0}};
    for (u = 0; u < BANKS; u = u + 1) begin
      entry_req = entry_req | ({ENTRIES{bank_grant[u]}} & slot_chosen[u*ENTRIES+:ENTRIES]);
      entry_mask_now = entry_mask_now | ({ENTRIES{bank_grant[u]}} &
          entry_mask_pick[u*ENTRIES+:ENTRIES]);
    end
  end

  wire [ENTRIES-1:0] entry_grant;
  wire [ENTRIES-1:0] entry_above;

  gcr_rr #(
      .N(ENTRIES)
  ) u_entry (
      .req        (entry_req),
      .mask       (entry_mask_now),
      .grant      (entry_grant),
      .grant_above(entry_above)
  );

  // presented request; a walker is picked while it is ready, so it takes the
  // request in the next cycle
  reg                    sel_valid_reg;
  reg     [WALKER_W-1:0] sel_walker_reg;
  reg     [  BANK_W-1:0] sel_bank_reg;
  reg     [ ENTRY_W-1:0] sel_entry_reg;

  reg     [NWALKERS-1:0] sel_hot;
  integer                s;

  always @* begin
    for (s = 0; s < NWALKERS; s = s + 1) begin
      sel_hot[s] = sel_valid_reg && (sel_walker_reg == s[WALKER_W-1:0]);
    end
  end

  wire                accepted = |(sel_hot & m_walk_ready);
  wire [NWALKERS-1:0] walker_free = m_walk_ready & ~sel_hot;
  wire [NWALKERS-1:0] walker_grant;

  gcr_rr #(
      .N(NWALKERS)
  ) u_walker (
      .req        (walker_free),
      .mask       ({NWALKERS{1'b1}}),
      .grant      (walker_grant),
      .grant_above(walker_above)
  );

  // a pick is used, by an issue or by being dropped, whenever a walker can take a request
  wire load = !sel_valid_reg || accepted;
  wire go = load && (|walker_free);
  wire issue = go && (|bank_req);
  wire pick_load = !pick_valid_reg || go;

  // one-hot to index
  reg [WALKER_W-1:0] walker_index;
  reg [BANK_W-1:0] bank_index;
  reg [ENTRY_W-1:0] entry_index;
  integer x;

  always @* begin
    walker_index = {WALKER_W{1'b0}};
    bank_index   = {BANK_W{1'b0}};
    entry_index  = {ENTRY_W{1'b0}};
    for (x = 0; x < NWALKERS; x = x + 1) begin
      walker_index = walker_index | ({WALKER_W{walker_grant[x]}} & x[WALKER_W-1:0]);
    end
    for (x = 0; x < BANKS; x = x + 1) begin
      bank_index = bank_index | ({BANK_W{bank_grant[x]}} & x[BANK_W-1:0]);
    end
    for (x = 0; x < ENTRIES; x = x + 1) begin
      entry_index = entry_index | ({ENTRY_W{entry_grant[x]}} & x[ENTRY_W-1:0]);
    end
  end

  // pointers
  integer y;
  integer z;

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg  <= 1'b0;
      pick_hot_reg    <= {NDOMAINS{1'b0}};
      pick_domain_reg <= {DOM_W{1'b0}};
      domain_mask_reg <= {NDOMAINS{1'b1}};
    end else if (pick_load) begin
      pick_valid_reg  <= |domain_req;
      pick_hot_reg    <= domain_grant;
      pick_domain_reg <= domain_index;
      if (|domain_req) begin
        domain_mask_reg <= domain_above;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bank_mask_reg  <= {NDOMAINS * BANKS{1'b1}};
      entry_mask_reg <= {NDOMAINS * BANKS * ENTRIES{1'b1}};
    end else if (issue) begin
      for (y = 0; y < NDOMAINS; y = y + 1) begin
        if (pick_hot_reg[y]) begin
          bank_mask_reg[y*BANKS+:BANKS] <= bank_above;
          for (z = 0; z < BANKS; z = z + 1) begin
            if (bank_grant[z]) begin
              entry_mask_reg[(y*BANKS+z)*ENTRIES+:ENTRIES] <= entry_above;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sel_valid_reg <= 1'b0;
    end else if (issue) begin
      sel_valid_reg <= 1'b1;
    end else if (accepted) begin
      sel_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      sel_walker_reg <= walker_index;
      sel_bank_reg   <= bank_index;
      sel_entry_reg  <= entry_index;
    end
  end

  // request from the entry, which is walking and holds still
  wire [BANK_W+ENTRY_W-1:0] sel_slot = {sel_bank_reg, sel_entry_reg};
  reg [WREQ_W-1:0] walk_req;

  always @* begin
    walk_req = {WREQ_W{1'b0}};
    walk_req[`GCR_WREQ_CTX] = entry_ctx[sel_slot*CTX_W+:CTX_W];
    walk_req[`GCR_WREQ_CT] = entry_ct[sel_slot];
    walk_req[`GCR_WREQ_BANK] = sel_bank_reg;
    walk_req[`GCR_WREQ_ENTRY] = sel_entry_reg;
    walk_req[`GCR_WREQ_PACC] = entry_pacc[sel_slot*PACC_W+:PACC_W];
  end

  assign m_walk_valid = sel_hot;
  assign m_walk_req   = {NWALKERS{walk_req}};
  assign grant_valid  = {BANKS{issue}} & bank_grant;
  assign grant_entry  = entry_index;

endmodule
