`include "gcr_defs.vh"

// Miss tables of banks 0 and 1 and the walker allocator, connected as in the L2 TLB, with
// walkers and the fill path modelled from their specifications. Banks 2 and 3 stay empty,
// which keeps the proof short. Contexts vary in the page, ASID, domain and first-stage root
// bits only, the rest being zero. A miss may be private, and its access type stands for the
// other access fields, which the entry keeps and the walk request carries. No fence is
// broadcast and no miss is detached; the detach proof has its own job.
module gcr_miss_formal #(
    parameter int NCORES   = 2,
    parameter int NDOMAINS = 2,
    parameter int NWALKERS = 2,
    parameter int SET_W    = 2
) (
    input logic clk,
    input logic rst,

    // misses in s3, per bank
    input logic [`GCR_NBANKS-1:0] miss_valid,
    input logic [`GCR_NBANKS*2-1:0] miss_page,
    input logic [`GCR_NBANKS-1:0] miss_asid,
    input logic [`GCR_NBANKS-1:0] miss_domain,
    input logic [`GCR_NBANKS-1:0] miss_root,
    input logic [`GCR_NBANKS*`GCR_SRC_W-1:0] miss_src,
    input logic [`GCR_NBANKS*`GCR_KEYGEN_W-1:0] miss_keygen,
    input logic [`GCR_NBANKS*SET_W-1:0] miss_set,
    input logic [`GCR_NBANKS-1:0] miss_ct,
    input logic [`GCR_NBANKS-1:0] miss_private,
    input logic [`GCR_NBANKS*`GCR_ACC_W-1:0] miss_acc,

    // walker choices
    input logic [NWALKERS-1:0] walker_ready,
    input logic [NWALKERS-1:0] walker_finish,
    input logic [NWALKERS-1:0] fill_go
);

  localparam int BANKS = `GCR_NBANKS;
  localparam int ENTRIES = `GCR_MISS_ENTRIES;
  localparam int ENTRY_W = `GCR_MENTRY_W;
  localparam int CTX_W = `GCR_CTX_W;
  localparam int WAITERS = 4 * NCORES;
  localparam int SRC_W = `GCR_SRC_W;
  localparam int WREQ_W = `GCR_WREQ_W;
  localparam int PACC_W = `GCR_PACC_W;

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  // reset in the first cycle
  always_comb if (init_reg) assume (rst);

  // miss tables
  logic [BANKS*CTX_W-1:0] ctx;
  logic [BANKS-1:0] joined;
  logic [BANKS-1:0] allocated;
  logic [BANKS-1:0] retry;
  logic [BANKS-1:0] free_valid;
  logic [ENTRY_W-1:0] free_entry;
  logic [BANKS-1:0] grant_valid;
  logic [ENTRY_W-1:0] grant_entry;
  logic [BANKS*ENTRIES-1:0] queued;
  logic [BANKS*ENTRIES-1:0] walking;
  logic [BANKS*ENTRIES*CTX_W-1:0] entry_ctx;
  logic [BANKS*ENTRIES-1:0] entry_ct;
  logic [BANKS*PACC_W-1:0] pacc;
  logic [BANKS*ENTRIES*PACC_W-1:0] entry_pacc;
  logic [BANKS*ENTRIES*WAITERS-1:0] waiters;

  localparam int LIVE = 2;

  logic [LIVE*ENTRIES-1:0] detached;

  for (genvar b = LIVE; b < BANKS; b++) begin : g_empty
    assign joined[b] = 1'b0;
    assign allocated[b] = 1'b0;
    assign retry[b] = 1'b0;
    assign queued[b*ENTRIES+:ENTRIES] = '0;
    assign walking[b*ENTRIES+:ENTRIES] = '0;
    assign entry_ctx[b*ENTRIES*CTX_W+:ENTRIES*CTX_W] = '0;
    assign entry_ct[b*ENTRIES+:ENTRIES] = '0;
    assign entry_pacc[b*ENTRIES*PACC_W+:ENTRIES*PACC_W] = '0;
    assign waiters[b*ENTRIES*WAITERS+:ENTRIES*WAITERS] = '0;
    always_comb if (!rst) assume (!miss_valid[b]);
  end

  for (genvar b = 0; b < LIVE; b++) begin : g_bank
    // The keyed index maps one context under one key to one bank, so the page bits
    // below the free ones name the bank here (interface, keyed index).
    logic [CTX_W-1:0] bank_ctx;
    logic [`GCR_VPN_W-1:0] page;
    logic [`GCR_ASID_W-1:0] asid;
    logic [`GCR_DOM_W-1:0] domain;
    logic [`GCR_PPN_W-1:0] root;

    always_comb begin
      page = `GCR_VPN_W'({miss_page[b*2+:2], 2'(b)});
      asid = `GCR_ASID_W'(miss_asid[b]);
      domain = `GCR_DOM_W'(miss_domain[b]);
      root = `GCR_PPN_W'(miss_root[b]);
      bank_ctx = '0;
      bank_ctx[`GCR_CTX_VPN] = page;
      bank_ctx[`GCR_CTX_ASID] = asid;
      bank_ctx[`GCR_CTX_DOM] = domain;
      bank_ctx[`GCR_CTX_S1PPN] = root;
      ctx[b*CTX_W+:CTX_W] = bank_ctx;
      pacc[b*PACC_W+:PACC_W] = '0;
      pacc[b*PACC_W+`GCR_PACC_PRIVATE] = miss_private[b];
      pacc[b*PACC_W+:`GCR_ACC_W] = miss_acc[b*`GCR_ACC_W+:`GCR_ACC_W];
    end

    /* verilator lint_off PINCONNECTEMPTY */
    gcr_l2mt #(
        .NCORES  (NCORES),
        .NDOMAINS(NDOMAINS),
        .SET_W   (SET_W)
    ) u_mt (
        .clk           (clk),
        .rst           (rst),
        .lookup_valid  (miss_valid[b]),
        .miss_valid    (miss_valid[b]),
        .miss_ctx      (ctx[b*CTX_W+:CTX_W]),
        .miss_keygen   (miss_keygen[b*`GCR_KEYGEN_W+:`GCR_KEYGEN_W]),
        .miss_set      (miss_set[b*SET_W+:SET_W]),
        .miss_ct       (miss_ct[b]),
        .miss_src      (miss_src[b*SRC_W+:SRC_W]),
        .miss_pacc     (pacc[b*PACC_W+:PACC_W]),
        .miss_fenced   (1'b0),
        .miss_joined   (joined[b]),
        .miss_allocated(allocated[b]),
        .miss_retry    (retry[b]),
        .free_valid    (free_valid[b]),
        .free_entry    (free_entry),
        .grant_valid   (grant_valid[b]),
        .grant_entry   (grant_entry),
        .fence_valid   (1'b0),
        .fence         ('0),
        .entry_queued  (queued[b*ENTRIES+:ENTRIES]),
        .entry_walking (walking[b*ENTRIES+:ENTRIES]),
        .entry_ctx     (entry_ctx[b*ENTRIES*CTX_W+:ENTRIES*CTX_W]),
        .entry_keygen  (),
        .entry_set     (),
        .entry_ct      (entry_ct[b*ENTRIES+:ENTRIES]),
        .entry_pacc    (entry_pacc[b*ENTRIES*PACC_W+:ENTRIES*PACC_W]),
        .entry_waiters (waiters[b*ENTRIES*WAITERS+:ENTRIES*WAITERS]),
        .entry_detached(detached[b*ENTRIES+:ENTRIES]),
        .wake_valid    (),
        .wake_domain   (),
        .lapse_valid   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // walker allocator
  logic [NWALKERS-1:0] walk_valid;
  logic [NWALKERS-1:0] walk_ready;
  logic [NWALKERS*WREQ_W-1:0] walk_req;

  gcr_walloc #(
      .NWALKERS(NWALKERS),
      .NDOMAINS(NDOMAINS)
  ) u_walloc (
      .clk         (clk),
      .rst         (rst),
      .entry_queued(queued),
      .entry_ctx   (entry_ctx),
      .entry_ct    (entry_ct),
      .entry_pacc  (entry_pacc),
      .grant_valid (grant_valid),
      .grant_entry (grant_entry),
      .m_walk_valid(walk_valid),
      .m_walk_ready(walk_ready),
      .m_walk_req  (walk_req)
  );

  // walk request fields
  logic [`GCR_BANK_W-1:0] req_bank[NWALKERS];
  logic [ENTRY_W-1:0] req_entry[NWALKERS];
  logic [PACC_W-1:0] req_pacc[NWALKERS];

  always_comb begin
    for (int w = 0; w < NWALKERS; w++) begin
      logic [WREQ_W-1:0] one;
      one = walk_req[w*WREQ_W+:WREQ_W];
      req_bank[w] = one[`GCR_WREQ_BANK];
      req_entry[w] = one[`GCR_WREQ_ENTRY];
      req_pacc[w] = one[`GCR_WREQ_PACC];
    end
  end

  // Walkers run one walk at a time and take a request only while idle. A finished walk
  // waits for its fill, and at most one fill enters the banks a cycle (architecture,
  // walkers and superpage array); the fill frees the entry it names in its write stage.
  localparam logic [1:0] W_IDLE = 2'd0;
  localparam logic [1:0] W_WALK = 2'd1;
  localparam logic [1:0] W_FILL = 2'd2;

  logic [NWALKERS*2-1:0] wstate_reg;
  logic [NWALKERS*`GCR_BANK_W-1:0] wbank_reg;
  logic [NWALKERS*ENTRY_W-1:0] wentry_reg;
  logic [NWALKERS-1:0] filling;
  logic fill_fire;
  logic [$clog2(NWALKERS)-1:0] fill_walker;

  always_comb begin
    for (int w = 0; w < NWALKERS; w++) begin
      walk_ready[w] = !rst && wstate_reg[w*2+:2] == W_IDLE && walker_ready[w];
      filling[w] = wstate_reg[w*2+:2] == W_FILL && fill_go[w];
    end
    fill_fire = 1'b0;
    fill_walker = '0;
    for (int w = NWALKERS - 1; w >= 0; w--) begin
      if (filling[w]) begin
        fill_fire = 1'b1;
        fill_walker = w[$clog2(NWALKERS)-1:0];
      end
    end
    free_entry = wentry_reg[fill_walker*ENTRY_W+:ENTRY_W];
    for (int b = 0; b < BANKS; b++) begin
      free_valid[b] = !rst && fill_fire && wbank_reg[fill_walker*`GCR_BANK_W+:`GCR_BANK_W] == b;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NWALKERS; w++) begin
      if (rst) begin
        wstate_reg[w*2+:2] <= W_IDLE;
      end else if (walk_valid[w] && walk_ready[w]) begin
        wstate_reg[w*2+:2] <= W_WALK;
        wbank_reg[w*`GCR_BANK_W+:`GCR_BANK_W] <= req_bank[w];
        wentry_reg[w*ENTRY_W+:ENTRY_W] <= req_entry[w];
      end else if (wstate_reg[w*2+:2] == W_WALK && walker_finish[w]) begin
        wstate_reg[w*2+:2] <= W_FILL;
      end else if (fill_fire && fill_walker == w) begin
        wstate_reg[w*2+:2] <= W_IDLE;
      end
    end
  end

  // sources waiting for a response
  logic [WAITERS-1:0] waiting_reg;
  logic [WAITERS-1:0] answered;
  logic [WAITERS-1:0] joining;

  always_comb begin
    answered = '0;
    joining = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (free_valid[b]) answered = answered | waiters[(b*ENTRIES+free_entry)*WAITERS+:WAITERS];
      if (joined[b] || allocated[b]) joining[miss_src[b*SRC_W+:SRC_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) waiting_reg <= '0;
    else waiting_reg <= (waiting_reg & ~answered) | joining;
  end

  // the context bits a source missed on in the cycle before, the others being zero
  localparam int ASKED_W = 7;

  function automatic logic [ASKED_W-1:0] varied(input logic [CTX_W-1:0] c);
    logic [`GCR_VPN_W-1:0] page;
    logic [`GCR_ASID_W-1:0] asid;
    logic [`GCR_DOM_W-1:0] domain;
    logic [`GCR_PPN_W-1:0] root;
    page = c[`GCR_CTX_VPN];
    asid = c[`GCR_CTX_ASID];
    domain = c[`GCR_CTX_DOM];
    root = c[`GCR_CTX_S1PPN];
    return {root[0], domain[0], asid[0], page[3:0]};
  endfunction

  logic [BANKS-1:0] asked_reg;
  logic [BANKS*SRC_W-1:0] asked_src_reg;
  logic [BANKS*ASKED_W-1:0] asked_ctx_reg;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      asked_reg[b] <= !rst && (joined[b] || allocated[b]);
      asked_src_reg[b*SRC_W+:SRC_W] <= miss_src[b*SRC_W+:SRC_W];
      asked_ctx_reg[b*ASKED_W+:ASKED_W] <= varied(ctx[b*CTX_W+:CTX_W]);
    end
  end

  // An MSHR has one miss outstanding and sends it to one bank (architecture, L1 TLB), a
  // bank has one op in s3, so a miss and a fill never meet there (architecture, L2 banks),
  // and source ids stop at 4*NCORES.
  always_comb begin
    if (!rst) begin
      for (int b = 0; b < BANKS; b++) begin
        if (miss_valid[b]) begin
          assume (miss_src[b*SRC_W+:SRC_W] < WAITERS);
          assume (!waiting_reg[miss_src[b*SRC_W+:SRC_W]]);
          assume (!free_valid[b]);
        end
        for (int o = b + 1; o < BANKS; o++) begin
          if (miss_valid[b] && miss_valid[o]) assume (miss_src[b*SRC_W+:SRC_W] != miss_src[o*SRC_W+:SRC_W]);
        end
      end
    end
  end

  // the context bits a miss of a bank can carry, the others being zero
  function automatic logic shaped(input logic [CTX_W-1:0] c, input int bank);
    logic [CTX_W-1:0] kept;
    logic [`GCR_VPN_W-1:0] page;
    page = c[`GCR_CTX_VPN];
    kept = '0;
    kept[`GCR_CTX_VPN] = page & `GCR_VPN_W'(15);
    kept[`GCR_CTX_ASID] = c[`GCR_CTX_ASID] & `GCR_ASID_W'(1);
    kept[`GCR_CTX_DOM] = c[`GCR_CTX_DOM] & `GCR_DOM_W'(1);
    kept[`GCR_CTX_S1PPN] = c[`GCR_CTX_S1PPN] & `GCR_PPN_W'(1);
    return kept == c && page[1:0] == 2'(bank);
  endfunction

  // one walk serves one whole context
  function automatic logic same_walk(input logic [CTX_W-1:0] a, input logic [CTX_W-1:0] c);
    return a == c;
  endfunction

  // owners of a walking entry: the request presented by the allocator, or a walker

  logic [BANKS*ENTRIES*2-1:0] owners;
  logic [WAITERS*6-1:0] holders;
  logic [BANKS-1:0] misplaced;
  logic presented;
  logic [`GCR_BANK_W+ENTRY_W-1:0] presented_slot;
  logic [PACC_W-1:0] presented_pacc;
  logic [BANKS*ENTRIES-1:0] private_live;
  logic [BANKS*ENTRIES*7-1:0] waiter_count;

  always_comb begin
    presented = 1'b0;
    presented_slot = '0;
    presented_pacc = '0;
    for (int w = 0; w < NWALKERS; w++) begin
      if (walk_valid[w]) begin
        presented = 1'b1;
        presented_slot = {req_bank[w], req_entry[w]};
        presented_pacc = req_pacc[w];
      end
    end
    for (int q = 0; q < BANKS * ENTRIES; q++) begin
      private_live[q] = (queued[q] || walking[q]) && entry_pacc[q*PACC_W+`GCR_PACC_PRIVATE];
      waiter_count[q*7+:7] = '0;
      for (int s = 0; s < WAITERS; s++) begin
        waiter_count[q*7+:7] = waiter_count[q*7+:7] + 7'(waiters[q*WAITERS+s]);
      end
    end
    owners = '0;
    for (int q = 0; q < BANKS * ENTRIES; q++) begin
      owners[q*2+:2] = 2'(presented && presented_slot == q[`GCR_BANK_W+ENTRY_W-1:0]);
      for (int w = 0; w < NWALKERS; w++) begin
        if (wstate_reg[w*2+:2] != W_IDLE &&
            {wbank_reg[w*`GCR_BANK_W+:`GCR_BANK_W], wentry_reg[w*ENTRY_W+:ENTRY_W]} ==
            q[`GCR_BANK_W+ENTRY_W-1:0]) begin
          owners[q*2+:2] = owners[q*2+:2] + 2'd1;
        end
      end
    end
    holders = '0;
    for (int s = 0; s < WAITERS; s++) begin
      for (int q = 0; q < BANKS * ENTRIES; q++) begin
        if ((queued[q] || walking[q]) && waiters[q*WAITERS+s]) holders[s*6+:6] = holders[s*6+:6] + 6'd1;
      end
    end
    misplaced = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int q = 0; q < BANKS * ENTRIES; q++) begin
        if (asked_reg[b] && (queued[q] || walking[q]) && waiters[q*WAITERS+asked_src_reg[b*SRC_W+:SRC_W]] &&
            varied(entry_ctx[q*CTX_W+:CTX_W]) != asked_ctx_reg[b*ASKED_W+:ASKED_W]) begin
          misplaced[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      for (int b = 0; b < BANKS; b++) begin
        // a miss joins, allocates or is retried, exactly one of them
        assert (32'(joined[b]) + 32'(allocated[b]) + 32'(retry[b]) == 32'(miss_valid[b]));

        // a private miss joins no walk
        assert (!(miss_valid[b] && miss_private[b] && joined[b]));

        // at most one shared walk per context: no two live entries of one walk
        // unless one of them is private
        for (int i = 0; i < ENTRIES; i++) begin
          for (int j = i + 1; j < ENTRIES; j++) begin
            if ((queued[b*ENTRIES+i] || walking[b*ENTRIES+i]) &&
                (queued[b*ENTRIES+j] || walking[b*ENTRIES+j]) &&
                !private_live[b*ENTRIES+i] && !private_live[b*ENTRIES+j]) begin
              assert (!same_walk(entry_ctx[(b*ENTRIES+i)*CTX_W+:CTX_W],
                                 entry_ctx[(b*ENTRIES+j)*CTX_W+:CTX_W]));
            end
          end
        end
      end

      // a walking entry has exactly one walk, a queued or free one none, and a private
      // entry has exactly one waiter, which no later miss joins
      for (int q = 0; q < BANKS * ENTRIES; q++) begin
        assert (owners[q*2+:2] == 2'(walking[q]));
        assert (!(queued[q] && walking[q]));
        if (private_live[q]) assert (waiter_count[q*7+:7] == 7'd1);
      end

      // with no fence and no detached miss, nothing is detached
      assert (detached == '0);

      // a live entry holds a context as the misses build them
      for (int q = 0; q < LIVE * ENTRIES; q++) begin
        if (queued[q] || walking[q]) assert (shaped(entry_ctx[q*CTX_W+:CTX_W], q / ENTRIES));
      end

      // the walk request carries the access fields of the miss that allocated its entry
      if (presented) assert (presented_pacc == entry_pacc[presented_slot*PACC_W+:PACC_W]);

      // every waiting source is in exactly one live entry and is answered by its fill
      for (int s = 0; s < WAITERS; s++) begin
        assert (holders[s*6+:6] == 6'(waiting_reg[s]));
      end
      assert ((answered & ~waiting_reg) == '0);

      // and the entry a miss joined or took walks the context of that miss
      assert (misplaced == '0);
    end
  end

endmodule
