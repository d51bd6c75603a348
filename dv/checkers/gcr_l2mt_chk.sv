`include "gcr_defs.vh"

module gcr_l2mt_chk #(
    parameter int NCORES   = 8,
    parameter int NDOMAINS = 16
) (
    input logic clk,
    input logic rst,

    input logic                                       lookup_valid,
    input logic                                       miss_valid,
    input logic [                     `GCR_CTX_W-1:0] miss_key,
    input logic [                     `GCR_SRC_W-1:0] miss_src,
    input logic                                       miss_private,
    input logic                                       miss_detached,
    input logic                                       miss_fenced,
    input logic                                       miss_joined,
    input logic                                       miss_allocated,
    input logic                                       miss_retry,
    input logic                                       free_valid,
    input logic [                  `GCR_MENTRY_W-1:0] free_entry,
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_queued,
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_walking,
    input logic [   `GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] entry_ctx,
    input logic [     `GCR_MISS_ENTRIES*4*NCORES-1:0] entry_waiters,
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_private,
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_detached,
    input logic [  `GCR_MISS_ENTRIES*`GCR_PACC_W-1:0] entry_pacc,
    input logic                                       fence_valid,
    input logic [                   `GCR_FENCE_W-1:0] fence,

    // reservations
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_reserved,
    input logic [   `GCR_MISS_ENTRIES*`GCR_SRC_W-1:0] entry_holder,
    input logic [              `GCR_MISS_ENTRIES-1:0] alloc_hot,
    input logic                                       event_valid,
    input logic                                       reserve,
    input logic [                     `GCR_DOM_W-1:0] reserve_domain,
    input logic [                     `GCR_SRC_W-1:0] reserve_src
);

  localparam int ENTRIES = `GCR_MISS_ENTRIES;
  localparam int CTX_W = `GCR_CTX_W;
  localparam int WAITERS = 4 * NCORES;
  localparam int SRC_W = `GCR_SRC_W;
  localparam int DOM_W = `GCR_DOM_W;

  // one walk serves one whole context: page, kind, ASID, VMID, domain, G-stage MXR, both
  // modes and both roots
  localparam int KEY_W = `GCR_CTX_W;
  localparam int PACC_W = `GCR_PACC_W;

  function automatic bit same_walk(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    return a == b;
  endfunction

  // arguments carry the sampled values into the functions
  function automatic bit walk_twice(logic [ENTRIES-1:0] live, logic [ENTRIES*CTX_W-1:0] ctx);
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (live[i] && live[j] && same_walk(ctx[i*CTX_W+:KEY_W], ctx[j*CTX_W+:KEY_W])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the number of waiters of each live private entry, which must be one
  function automatic bit private_shared(logic [ENTRIES-1:0] live,
                                        logic [ENTRIES*WAITERS-1:0] waiters);
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e] && !$onehot(waiters[e*WAITERS+:WAITERS])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit waiter_twice(logic [ENTRIES-1:0] live,
                                      logic [ENTRIES*WAITERS-1:0] waiters);
    logic [WAITERS-1:0] seen;
    seen = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e]) begin
        if ((seen & waiters[e*WAITERS+:WAITERS]) != '0) return 1'b1;
        seen = seen | waiters[e*WAITERS+:WAITERS];
      end
    end
    return 1'b0;
  endfunction

  function automatic bit joined_elsewhere(logic [ENTRIES-1:0] live,
                                          logic [ENTRIES*CTX_W-1:0] ctx,
                                          logic [ENTRIES*WAITERS-1:0] waiters,
                                          logic [`GCR_SRC_W-1:0] src, logic [KEY_W-1:0] asked);
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e] && waiters[e*WAITERS+int'(src)] && !same_walk(ctx[e*CTX_W+:KEY_W], asked)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  wire [ENTRIES-1:0] busy = entry_queued | entry_walking;
  wire [ENTRIES-1:0] free_entries = ~(busy | entry_reserved);
  wire [WAITERS-1:0] src_hot = {{(WAITERS - 1) {1'b0}}, 1'b1} << miss_src;

  // waiter vectors as they stand at the free, for the answered sources
  logic [WAITERS-1:0] waiting_reg;
  logic [WAITERS-1:0] answered;

  always_comb begin
    answered = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_valid && free_entry == e[`GCR_MENTRY_W-1:0]) answered = entry_waiters[e*WAITERS+:WAITERS];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_reg <= '0;
    end else begin
      waiting_reg <= (waiting_reg & ~answered) | ((miss_joined || miss_allocated) ? src_hot : '0);
    end
  end

  // a miss joins, allocates or is retried, exactly one of them
  assert property (@(posedge clk) disable iff (rst)
    int'(miss_joined) + int'(miss_allocated) + int'(miss_retry) == int'(miss_valid))
  else $error("l2mt: miss neither joined, allocated nor retried exactly once");

  // a miss and a fill never meet in s3, and an MSHR has one miss at a time
  assert property (@(posedge clk) disable iff (rst) !(miss_valid && free_valid))
  else $error("l2mt: miss and free in one cycle");

  assert property (@(posedge clk) disable iff (rst) miss_valid |-> (waiting_reg & src_hot) == '0)
  else $error("l2mt: second miss of a waiting source");

  // at most one shared walk per context, beside which private and detached walks may run
  assert property (@(posedge clk) disable iff (rst)
    !walk_twice(busy & ~entry_private & ~entry_detached, entry_ctx))
  else $error("l2mt: two live entries for one walk");

  // the context rule of the interface specification for detaching: kind, ASID, VMID and
  // domain, never the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit fence_takes(logic [`GCR_FENCE_W-1:0] f, logic [CTX_W-1:0] ctx);
    logic [1:0] kind;
    bit asid_ok, vmid_eq, domain_ok;
    kind = ctx[`GCR_CTX_KIND];
    asid_ok = !f[`GCR_FENCE_ASV] || ctx[`GCR_CTX_ASID] == f[`GCR_FENCE_ASID];
    vmid_eq = ctx[`GCR_CTX_VMID] == f[`GCR_FENCE_VMID];
    domain_ok = !f[`GCR_FENCE_DONLY] || ctx[`GCR_CTX_DOM] == f[`GCR_FENCE_DOM];
    if (!domain_ok) return 1'b0;
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: return kind == `GCR_KIND_S && asid_ok;
      `GCR_FENCE_VVMA: return kind == `GCR_KIND_VS && vmid_eq && asid_ok;
      `GCR_FENCE_GVMA:
      return (kind == `GCR_KIND_VS || kind == `GCR_KIND_G) && (!f[`GCR_FENCE_VMV] || vmid_eq);
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit waits_in(logic [ENTRIES-1:0] live, logic [ENTRIES*WAITERS-1:0] waiters,
                                  logic [`GCR_SRC_W-1:0] src);
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e] && waiters[e*WAITERS+int'(src)]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a detached miss joins nothing, and no miss joins an entry that was detached before it
  a_detached_not_joining :
  assert property (@(posedge clk) disable iff (rst)
    miss_valid && (miss_detached || miss_fenced) |-> !miss_joined)
  else $error("l2mt: detached miss joined a walk");

  a_detached_not_joined :
  assert property (@(posedge clk) disable iff (rst)
    miss_joined |=> !waits_in(busy & $past(entry_detached), entry_waiters, $past(miss_src)))
  else $error("l2mt: miss joined a detached entry");

  // a detached or fenced miss starts a detached entry, whose walk request asks for a
  // detached walk
  a_detached_alloc :
  assert property (@(posedge clk) disable iff (rst)
    miss_allocated && (miss_detached || miss_fenced) |=> (entry_detached & $past(alloc_hot)) != '0)
  else $error("l2mt: detached miss allocated an attached entry");

  for (genvar q = 0; q < ENTRIES; q++) begin : g_detach
    a_detach_request :
    assert property (@(posedge clk) disable iff (rst)
      entry_queued[q] && entry_detached[q] |-> entry_pacc[q*PACC_W+`GCR_PACC_DETACH])
    else $error("l2mt: queued detached entry %0d without a detached walk request", q);

    // the fence of a cycle detaches every live entry of a context it matches, for good
    a_fence_detaches :
    assert property (@(posedge clk) disable iff (rst)
      fence_valid && busy[q] && fence_takes(fence, entry_ctx[q*CTX_W+:CTX_W]) |=>
        !busy[q] || entry_detached[q])
    else $error("l2mt: fence left entry %0d of its context attached", q);

    a_detach_kept :
    assert property (@(posedge clk) disable iff (rst)
      busy[q] && entry_detached[q] |=> !busy[q] || entry_detached[q])
    else $error("l2mt: live entry %0d attached again", q);
  end

  // a private miss joins no walk, and no miss joins a private walk, which keeps its one
  // waiter
  a_private_not_joining :
  assert property (@(posedge clk) disable iff (rst) miss_valid && miss_private |-> !miss_joined)
  else $error("l2mt: private miss joined a walk");

  a_private_one_waiter :
  assert property (@(posedge clk) disable iff (rst)
    !private_shared(busy & entry_private, entry_waiters))
  else $error("l2mt: private walk with other than one waiter");

  // every waiting source is in exactly one live entry, which walks its context, and the
  // fill of that entry answers it once
  assert property (@(posedge clk) disable iff (rst) !waiter_twice(busy, entry_waiters))
  else $error("l2mt: source waiting in two live entries");

  assert property (@(posedge clk) disable iff (rst)
    (miss_joined || miss_allocated) |=>
      !joined_elsewhere(busy, entry_ctx, entry_waiters, $past(miss_src), $past(miss_key)))
  else $error("l2mt: miss joined an entry of another walk");

  assert property (@(posedge clk) disable iff (rst) (answered & ~waiting_reg) == '0)
  else $error("l2mt: source answered that was not waiting");

  assert property (@(posedge clk) disable iff (rst) free_valid |-> |(busy & (1 << free_entry)))
  else $error("l2mt: free of an entry that is not live");

  // recorded sources as the retries and answers show them
  wire [DOM_W-1:0] miss_domain = miss_key[`GCR_CTX_DOM];
  logic [WAITERS-1:0] recorded_reg;
  logic [DOM_W-1:0] recorded_domain_reg[WAITERS];
  logic [WAITERS-1:0] recorded_now;
  logic [DOM_W-1:0] recorded_domain_now[WAITERS];

  // reservations given since a source was recorded: to other domains since its own domain's
  // last turn, and to other sources of its own domain
  int other_turns_reg[WAITERS];
  int own_turns_reg[WAITERS];

  always_comb begin
    for (int s = 0; s < WAITERS; s++) begin
      recorded_now[s] = recorded_reg[s] || (miss_retry && src_hot[s]);
      recorded_domain_now[s] = (miss_retry && src_hot[s]) ? miss_domain : recorded_domain_reg[s];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      recorded_reg <= '0;
      for (int s = 0; s < WAITERS; s++) begin
        other_turns_reg[s] <= 0;
        own_turns_reg[s]   <= 0;
      end
    end else begin
      for (int s = 0; s < WAITERS; s++) begin
        recorded_domain_reg[s] <= recorded_domain_now[s];
        if ((lookup_valid && !miss_retry && src_hot[s]) || (reserve && reserve_src == SRC_W'(s))) begin
          recorded_reg[s] <= 1'b0;
          other_turns_reg[s] <= 0;
          own_turns_reg[s] <= 0;
        end else begin
          recorded_reg[s] <= recorded_now[s];
          if (reserve && recorded_reg[s]) begin
            if (reserve_domain == recorded_domain_reg[s]) begin
              other_turns_reg[s] <= 0;
              own_turns_reg[s]   <= own_turns_reg[s] + 1;
            end else begin
              other_turns_reg[s] <= other_turns_reg[s] + 1;
            end
          end
        end
      end
    end
  end

  function automatic bit recorded_in(logic [WAITERS-1:0] recorded, logic [DOM_W-1:0] domain[WAITERS],
                                     logic [SRC_W-1:0] src, logic [DOM_W-1:0] want);
    for (int s = 0; s < WAITERS; s++) begin
      if (src == SRC_W'(s)) return recorded[s] && domain[s] == want;
    end
    return 1'b0;
  endfunction

  function automatic int holders_of(logic [ENTRIES-1:0] reserved,
                                     logic [ENTRIES*SRC_W-1:0] holder, int src);
    int count;
    count = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (reserved[e] && int'(holder[e*SRC_W+:SRC_W]) == src) count++;
    end
    return count;
  endfunction

  function automatic bit reserved_taken_by_other(logic [ENTRIES-1:0] reserved,
                                                 logic [ENTRIES*SRC_W-1:0] holder,
                                                 logic [ENTRIES-1:0] taken,
                                                 logic [SRC_W-1:0] src);
    for (int e = 0; e < ENTRIES; e++) begin
      if (reserved[e] && taken[e] && holder[e*SRC_W+:SRC_W] != src) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a reserved entry is taken only by the source it is reserved for, and a new miss never
  // takes one
  assert property (@(posedge clk) disable iff (rst)
    miss_allocated |-> !reserved_taken_by_other(entry_reserved, entry_holder, alloc_hot, miss_src))
  else $error("l2mt: reserved entry taken by another source");

  assert property (@(posedge clk) disable iff (rst)
    miss_valid && !miss_joined && holders_of(entry_reserved, entry_holder, int'(miss_src)) != 0
      |-> miss_allocated && (alloc_hot & entry_reserved) != '0)
  else $error("l2mt: source refused the entry reserved for it");

  assert property (@(posedge clk) disable iff (rst)
    miss_allocated && (alloc_hot & entry_reserved) == '0 |-> recorded_reg == '0)
  else $error("l2mt: free entry given to a new miss while a source is recorded");

  // one reservation per source, given only to a recorded source of the chosen domain, and
  // every free or passed-on entry, and every entry left free, goes to a recorded source
  for (genvar g = 0; g < WAITERS; g++) begin : g_source
    assert property (@(posedge clk) disable iff (rst)
      holders_of(entry_reserved, entry_holder, g) <= 1)
    else $error("l2mt: source %0d holds two reserved entries", g);

    // bound of a recorded source: at most NDOMAINS - 1 reservations to other domains between
    // turns of its domain, and at most WAITERS - 1 turns of its domain to other sources
    assert property (@(posedge clk) disable iff (rst)
      other_turns_reg[g] <= NDOMAINS - 1 && own_turns_reg[g] <= WAITERS - 1)
    else $error("l2mt: recorded source %0d passed over beyond its bound", g);
  end

  assert property (@(posedge clk) disable iff (rst)
    reserve |-> recorded_in(recorded_reg, recorded_domain_reg, reserve_src, reserve_domain))
  else $error("l2mt: reservation for a source that is not recorded in that domain");

  assert property (@(posedge clk) disable iff (rst) event_valid && recorded_reg != '0 |-> reserve)
  else $error("l2mt: entry freed while sources are recorded");

  assert property (@(posedge clk) disable iff (rst)
    recorded_reg != '0 && free_entries != '0 |-> ##[0:8] free_entries == '0 || recorded_reg == '0)
  else $error("l2mt: free entry left while sources are recorded");

  assert property (@(posedge clk) disable iff (rst) reserve |-> event_valid)
  else $error("l2mt: reservation without a free");


endmodule

bind gcr_l2mt gcr_l2mt_chk #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS)
) u_gcr_l2mt_chk (
    .clk           (clk),
    .rst           (rst),
    .lookup_valid  (lookup_valid),
    .miss_valid    (miss_valid),
    .miss_key      (miss_ctx),
    .miss_src      (miss_src),
    .miss_private  (miss_private),
    .miss_detached (miss_detached),
    .miss_fenced   (miss_fenced),
    .miss_joined   (miss_joined),
    .miss_allocated(miss_allocated),
    .miss_retry    (miss_retry),
    .free_valid    (free_valid),
    .free_entry    (free_entry),
    .entry_queued  (entry_queued),
    .entry_walking (entry_walking),
    .entry_ctx     (entry_ctx),
    .entry_waiters (entry_waiters),
    .entry_private (private_hot),
    .entry_detached(detached_reg),
    .entry_pacc    (pacc_reg),
    .fence_valid   (fence_valid),
    .fence         (fence),
    .entry_reserved(reserved_hot),
    .entry_holder  (holder_reg),
    .alloc_hot     (alloc_hot),
    .event_valid   (event_valid),
    .reserve       (reserve),
    .reserve_domain(turn_domain),
    .reserve_src   (holder_src)
);
