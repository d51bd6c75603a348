`include "gcr_defs.vh"

module gcr_l1ret (
    input wire clk,
    input wire rst,

    // hit slot, loaded at acceptance
    input wire                   hit_load,
    input wire [`GCR_XRSP_W-1:0] hit_word,

    // return buffer, one push per l2 response
    input wire                   push,
    input wire [`GCR_XRSP_W-1:0] push_word,

    // constant-time releases held with their mshrs
    input  wire [            `GCR_MSHRS-1:0] release_due,
    input  wire [            `GCR_MSHRS-1:0] release_held,
    input  wire [            `GCR_MSHRS-1:0] release_shown,
    input  wire [            `GCR_MSHRS-1:0] release_late,
    input  wire [`GCR_MSHRS*`GCR_XRSP_W-1:0] release_word,
    output wire [            `GCR_MSHRS-1:0] release_show,
    output wire [            `GCR_MSHRS-1:0] release_take,

    // towards the per-core merge
    output wire                   m_rsp_valid,
    input  wire                   m_rsp_ready,
    output wire [`GCR_XRSP_W-1:0] m_rsp,
    output wire                   m_rsp_release,

    // occupancy for the request port
    output wire       hit_valid,
    output wire       hit_drain,
    output wire [1:0] held_count,

    // fence drain
    input  wire fence_now,
    output wire fence_drain
);

  localparam HELD_LIMIT = 3;
  localparam XRSP_W = `GCR_XRSP_W;

  // response sources at the port
  localparam [1:0] OUT_HIT = 2'd0;
  localparam [1:0] OUT_HELD = 2'd1;
  localparam [1:0] OUT_RELEASE0 = 2'd2;
  localparam [1:0] OUT_RELEASE1 = 2'd3;

  // hit slot and return buffer
  reg                  hit_valid_reg;
  reg [    XRSP_W-1:0] hit_rsp_reg;
  reg [    XRSP_W-1:0] held_rsp_reg  [0:HELD_LIMIT-1];
  reg [HELD_LIMIT-1:0] held_valid_reg;
  reg [           1:0] held_read_reg;
  reg [           1:0] held_write_reg;
  reg [           1:0] held_count_reg;

  // A due release goes first (one on time ahead of a late one), then held responses, then
  // the hit slot, and whatever was offered and not taken stays.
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
      out_hold_reg   <= m_rsp_valid & ~m_rsp_ready;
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
      hit_rsp_reg <= hit_word;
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
        held_rsp_reg[h] <= push_word;
      end
    end
  end

  assign held_count = held_count_reg;

  // Responses held at a fence broadcast are marked, and the drain flag stays up until the
  // last marked one has been taken. Releases still waiting for their cycle are fetched again
  // instead, and only count once they have been offered.
  reg                   hit_mark_reg;
  reg  [HELD_LIMIT-1:0] held_mark_reg;
  reg  [`GCR_MSHRS-1:0] release_mark_reg;
  reg                   drain_reg;
  wire                  hit_mark_next;
  wire [HELD_LIMIT-1:0] held_mark_next;
  wire [`GCR_MSHRS-1:0] release_mark_next;

  assign hit_mark_next = hit_load ? fence_now
                                  : (hit_valid_reg & ~hit_drain & (hit_mark_reg | fence_now));
  assign held_mark_next = (held_push_at & {HELD_LIMIT{fence_now}})
                        | (held_valid_reg & ~held_pop_at & ~held_push_at
                           & (held_mark_reg | {HELD_LIMIT{fence_now}}));
  assign release_mark_next = release_held & (release_shown | release_show) & ~release_take
                           & (release_mark_reg | {`GCR_MSHRS{fence_now}});

  always @(posedge clk) begin
    if (rst) begin
      hit_mark_reg     <= 1'b0;
      held_mark_reg    <= {HELD_LIMIT{1'b0}};
      release_mark_reg <= {`GCR_MSHRS{1'b0}};
      drain_reg        <= 1'b0;
    end else begin
      hit_mark_reg     <= hit_mark_next;
      held_mark_reg    <= held_mark_next;
      release_mark_reg <= release_mark_next;
      drain_reg        <= hit_mark_next | (|held_mark_next) | (|release_mark_next);
    end
  end

  assign fence_drain = drain_reg;

endmodule
