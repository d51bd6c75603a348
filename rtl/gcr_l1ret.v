`include "gcr_defs.vh"

module gcr_l1ret #(
    parameter SLOTS = 16
) (
    input wire clk,
    input wire rst,

    // hit slot, loaded at acceptance
    input wire                    hit_load,
    input wire [ `GCR_XRSP_W-1:0] hit_word,
    input wire [`GCR_HCTX_W-1:0] hit_context,

    // return buffer, one push per l2 response
    input wire                    push,
    input wire [ `GCR_XRSP_W-1:0] push_word,
    input wire [`GCR_HCTX_W-1:0] push_context,

    // constant-time releases held with their mshrs
    input  wire [             `GCR_MSHRS-1:0] release_due,
    input  wire [             `GCR_MSHRS-1:0] release_shown,
    input  wire [             `GCR_MSHRS-1:0] release_late,
    input  wire [ `GCR_MSHRS*`GCR_XRSP_W-1:0] release_word,
    input  wire [`GCR_MSHRS*`GCR_HCTX_W-1:0] release_context,
    output wire [             `GCR_MSHRS-1:0] release_show,
    output wire [             `GCR_MSHRS-1:0] release_take,

    // towards the per-core merge, which offers this l1's response at the core port or
    // passes it over for the other l1's
    output wire                   m_rsp_valid,
    input  wire                   m_rsp_ready,
    input  wire                   m_rsp_offered,
    output wire [`GCR_XRSP_W-1:0] m_rsp,
    output wire                   m_rsp_release,

    // occupancy for the request port
    output wire       hit_valid,
    output wire       hit_drain,
    output wire [1:0] held_count,

    // fence drain per slot
    input  wire                    flush_fence_valid,
    input  wire [`GCR_FENCE_W-1:0] flush_fence,
    input  wire [       SLOTS-1:0] flush_slot,
    output wire [       SLOTS-1:0] fence_drain
);

  localparam HELD_LIMIT = 3;
  localparam XRSP_W = `GCR_XRSP_W;
  localparam HCTX_W = `GCR_HCTX_W;

  // response sources at the port
  localparam [1:0] OUT_HIT = 2'd0;
  localparam [1:0] OUT_HELD = 2'd1;
  localparam [1:0] OUT_RELEASE0 = 2'd2;
  localparam [1:0] OUT_RELEASE1 = 2'd3;

  // hit slot and return buffer
  reg                  hit_valid_reg;
  reg [    XRSP_W-1:0] hit_rsp_reg;
  reg [    XRSP_W-1:0] held_rsp_reg  [0:HELD_LIMIT-1];
  reg [    HCTX_W-1:0] hit_context_reg;
  reg [    HCTX_W-1:0] held_context_reg[0:HELD_LIMIT-1];
  reg [HELD_LIMIT-1:0] held_valid_reg;
  reg [           1:0] held_read_reg;
  reg [           1:0] held_write_reg;
  reg [           1:0] held_count_reg;

  // A due release goes first (one on time ahead of a late one), then held responses, then
  // the hit slot. Only a response that the core port offered and the core did not take
  // stays; one that the merge passed over for the other l1's is chosen afresh.
  reg  [       1:0] out_source;
  reg  [       1:0] out_source_reg;
  reg               out_hold_reg;
  reg  [XRSP_W-1:0] out_rsp;
  reg  [XRSP_W-1:0] held_head;
  wire              held_present;
  wire              out_take;
  wire              held_pop;
  wire              first_late;

  assign held_present = held_count_reg != 2'd0;
  assign first_late   = release_due[1] & release_late[0] & ~release_late[1];

  always @(*) begin
    if (out_hold_reg) begin
      out_source = out_source_reg;
    end else if (release_due[0] & ~first_late) begin
      out_source = OUT_RELEASE0;
    end else if (release_due[1]) begin
      out_source = OUT_RELEASE1;
    end else if (held_present) begin
      out_source = OUT_HELD;
    end else begin
      out_source = OUT_HIT;
    end
  end

  always @(*) begin
    case (held_read_reg)
      2'd1: held_head = held_rsp_reg[1];
      2'd2: held_head = held_rsp_reg[2];
      default: held_head = held_rsp_reg[0];
    endcase
    case (out_source)
      OUT_RELEASE0: out_rsp = release_word[0+:XRSP_W];
      OUT_RELEASE1: out_rsp = release_word[XRSP_W+:XRSP_W];
      OUT_HELD: out_rsp = held_head;
      default: out_rsp = hit_rsp_reg;
    endcase
  end

  assign m_rsp_valid = ~rst & (out_hold_reg | (|release_due) | held_present | hit_valid_reg);
  assign m_rsp       = out_rsp;

  assign out_take        = m_rsp_valid & m_rsp_ready;
  assign hit_drain       = out_take & (out_source == OUT_HIT);
  assign held_pop        = out_take & (out_source == OUT_HELD);
  assign release_show[0] = m_rsp_valid & (out_source == OUT_RELEASE0);
  assign release_show[1] = m_rsp_valid & (out_source == OUT_RELEASE1);
  assign release_take    = release_show & {`GCR_MSHRS{m_rsp_ready}};

  // a release offered on time takes the core port ahead of the other l1
  assign m_rsp_release   = |(release_show & ~release_shown & ~release_late);

  always @(posedge clk) begin
    if (rst) begin
      out_hold_reg   <= 1'b0;
      out_source_reg <= OUT_HIT;
    end else begin
      out_hold_reg   <= m_rsp_valid & m_rsp_offered & ~m_rsp_ready;
      out_source_reg <= out_source;
    end
  end

  // hit slot
  always @(posedge clk) begin
    if (rst) begin
      hit_valid_reg <= 1'b0;
    end else if (hit_load) begin
      hit_valid_reg <= 1'b1;
    end else if (hit_drain) begin
      hit_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hit_load) begin
      hit_rsp_reg     <= hit_word;
      hit_context_reg <= hit_context;
    end
  end

  assign hit_valid = hit_valid_reg;

  // return buffer, a three-entry ring
  wire [           1:0] held_read_next;
  wire [           1:0] held_write_next;
  reg  [HELD_LIMIT-1:0] held_push_at;
  reg  [HELD_LIMIT-1:0] held_pop_at;
  integer               h;

  assign held_read_next  = (held_read_reg == 2'd2) ? 2'd0 : held_read_reg + 2'd1;
  assign held_write_next = (held_write_reg == 2'd2) ? 2'd0 : held_write_reg + 2'd1;

  always @(*) begin
    for (h = 0; h < HELD_LIMIT; h = h + 1) begin
      held_push_at[h] = push & (held_write_reg == h[1:0]);
      held_pop_at[h]  = held_pop & (held_read_reg == h[1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_read_reg  <= 2'd0;
      held_write_reg <= 2'd0;
      held_count_reg <= 2'd0;
      held_valid_reg <= {HELD_LIMIT{1'b0}};
    end else begin
      if (held_pop) begin
        held_read_reg <= held_read_next;
      end
      if (push) begin
        held_write_reg <= held_write_next;
      end
      held_count_reg <= held_count_reg + {1'b0, push} - {1'b0, held_pop};
      held_valid_reg <= (held_valid_reg & ~held_pop_at) | held_push_at;
    end
  end

  always @(posedge clk) begin
    for (h = 0; h < HELD_LIMIT; h = h + 1) begin
      if (held_push_at[h]) begin
        held_rsp_reg[h]     <= push_word;
        held_context_reg[h] <= push_context;
      end
    end
  end

  assign held_count = held_count_reg;

  // A broadcast is judged in the cycle after it, against the responses still held then,
  // which are those held at the end of the broadcast cycle. Doing it a cycle late keeps the
  // compare between local registers, and the shootdown unit reads the drain from the
  // second cycle after the broadcast on, which this still meets.
  reg [`GCR_FENCE_W-1:0] judge_fence_reg;
  reg [       SLOTS-1:0] judge_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      judge_slot_reg <= {SLOTS{1'b0}};
    end else begin
      judge_slot_reg <= {SLOTS{flush_fence_valid}} & flush_slot;
    end
  end

  always @(posedge clk) begin
    judge_fence_reg <= flush_fence;
  end

  // A fault matches as a non-global 4 KiB page of its request, and a response without a
  // page-table translation matches nothing.
  localparam PLACES = 1 + HELD_LIMIT + `GCR_MSHRS;

  integer r;

  reg  [PLACES*HCTX_W-1:0] place_context;
  reg  [       PLACES-1:0] place_fault;
  wire [       PLACES-1:0] place_match;

  always @(*) begin
    place_context[0+:HCTX_W] = hit_context_reg;
    place_fault[0]           = hit_rsp_reg[`GCR_XRSP_FAULT];
    for (h = 0; h < HELD_LIMIT; h = h + 1) begin
      place_context[(1+h)*HCTX_W+:HCTX_W] = held_context_reg[h];
      place_fault[1+h]                    = held_rsp_reg[h][`GCR_XRSP_FAULT];
    end
    for (r = 0; r < `GCR_MSHRS; r = r + 1) begin
      place_context[(1+HELD_LIMIT+r)*HCTX_W+:HCTX_W] = release_context[r*HCTX_W+:HCTX_W];
      place_fault[1+HELD_LIMIT+r] = release_word[r*XRSP_W+`GCR_XRSP_FAULT];
    end
  end

  genvar p;
  generate
    for (p = 0; p < PLACES; p = p + 1) begin : g_match
      wire [HCTX_W-1:0] held = place_context[p*HCTX_W+:HCTX_W];
      wire              fault = place_fault[p];
      wire              entry_match;

      gcr_sdn_match u_match (
          .fence    (judge_fence_reg),
          .kind     (held[`GCR_HCTX_KIND]),
          .vpn      (held[`GCR_HCTX_VPN]),
          .size     (fault ? `GCR_SIZE_4K : held[`GCR_HCTX_SIZE]),
          .s1size   (fault ? `GCR_SIZE_4K : held[`GCR_HCTX_S1SIZE]),
          .asid     (held[`GCR_HCTX_ASID]),
          .vmid     (held[`GCR_HCTX_VMID]),
          .is_global(~fault & held[`GCR_HCTX_GLOBAL]),
          .domain   (held[`GCR_HCTX_DOM]),
          .match    (entry_match)
      );

      assign place_match[p] = held[`GCR_HCTX_PAGE] & entry_match;
    end
  endgenerate

  // Marks per slot, kept until the response is taken. A release counts from its release
  // cycle, because one not yet due at the broadcast is fetched again when its walk context
  // matches.
  reg  [               SLOTS-1:0] hit_mark_reg;
  reg  [               SLOTS-1:0] held_mark_reg    [0:HELD_LIMIT-1];
  reg  [`GCR_MSHRS*SLOTS-1:0] release_mark_reg;
  reg  [               SLOTS-1:0] drain_reg;
  wire [               SLOTS-1:0] hit_mark_next;
  reg  [               SLOTS-1:0] held_mark_next   [0:HELD_LIMIT-1];
  reg  [`GCR_MSHRS*SLOTS-1:0] release_mark_next;
  reg  [               SLOTS-1:0] drain_next;
  wire [          HELD_LIMIT-1:0] held_kept;
  wire [          `GCR_MSHRS-1:0] release_kept;

  assign held_kept    = held_valid_reg & ~held_pop_at & ~held_push_at;
  assign release_kept = release_due & ~release_take;

  assign hit_mark_next = {SLOTS{hit_valid_reg & ~hit_drain}}
                       & (hit_mark_reg | ({SLOTS{place_match[0]}} & judge_slot_reg));

  always @(*) begin
    drain_next = hit_mark_next;
    for (h = 0; h < HELD_LIMIT; h = h + 1) begin
      held_mark_next[h] = {SLOTS{held_kept[h]}}
                        & (held_mark_reg[h] | ({SLOTS{place_match[1+h]}} & judge_slot_reg));
      drain_next = drain_next | held_mark_next[h];
    end
    for (r = 0; r < `GCR_MSHRS; r = r + 1) begin
      release_mark_next[r*SLOTS+:SLOTS] =
          {SLOTS{release_kept[r]}}
          & (release_mark_reg[r*SLOTS+:SLOTS]
             | ({SLOTS{place_match[1+HELD_LIMIT+r]}} & judge_slot_reg));
      drain_next = drain_next | release_mark_next[r*SLOTS+:SLOTS];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hit_mark_reg     <= {SLOTS{1'b0}};
      release_mark_reg <= {(`GCR_MSHRS * SLOTS) {1'b0}};
      drain_reg        <= {SLOTS{1'b0}};
      for (h = 0; h < HELD_LIMIT; h = h + 1) begin
        held_mark_reg[h] <= {SLOTS{1'b0}};
      end
    end else begin
      hit_mark_reg     <= hit_mark_next;
      release_mark_reg <= release_mark_next;
      drain_reg        <= drain_next;
      for (h = 0; h < HELD_LIMIT; h = h + 1) begin
        held_mark_reg[h] <= held_mark_next[h];
      end
    end
  end

  assign fence_drain = drain_reg;

endmodule
