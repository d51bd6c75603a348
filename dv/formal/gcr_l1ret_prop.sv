`include "gcr_defs.vh"

// The L1 output offers a due release first, then the return buffer in push order, then the
// hit slot. A response that the core port offered and the core refused stays until taken,
// and one that the merge passed over is chosen afresh. A reference of that rule runs beside
// the unit, and one push into the return buffer, chosen freely, is followed to its delivery.
module gcr_l1ret_prop (
    input logic clk,
    input logic rst,

    input logic                   hit_load,
    input logic [`GCR_XRSP_W-1:0] hit_word,
    input logic                   push,
    input logic [`GCR_XRSP_W-1:0] push_word,

    input logic [            `GCR_MSHRS-1:0] release_due,
    input logic [            `GCR_MSHRS-1:0] release_late,
    input logic [`GCR_MSHRS*`GCR_XRSP_W-1:0] release_word,
    input logic [            `GCR_MSHRS-1:0] release_show,
    input logic [            `GCR_MSHRS-1:0] release_take,

    input logic                   m_rsp_valid,
    input logic                   m_rsp_ready,
    input logic                   m_rsp_offered,
    input logic [`GCR_XRSP_W-1:0] m_rsp,
    input logic                   hit_valid,
    input logic                   hit_drain,
    input logic [            1:0] held_count,

    // internal state, for the source seen and the induction
    input logic [            1:0] out_source,
    input logic [            1:0] out_source_reg,
    input logic                   out_hold_reg,
    input logic [`GCR_XRSP_W-1:0] hit_rsp_reg,
    input logic [            1:0] held_read_reg,
    input logic [            1:0] held_write_reg,
    input logic [            2:0] held_valid_reg,
    input logic [`GCR_XRSP_W-1:0] held_rsp0,
    input logic [`GCR_XRSP_W-1:0] held_rsp1,
    input logic [`GCR_XRSP_W-1:0] held_rsp2
);

  localparam int XRSP_W = `GCR_XRSP_W;
  localparam int PLACES = 3;

  localparam logic [1:0] OUT_HIT = 2'd0;
  localparam logic [1:0] OUT_HELD = 2'd1;
  localparam logic [1:0] OUT_RELEASE0 = 2'd2;
  localparam logic [1:0] OUT_RELEASE1 = 2'd3;

  (* anyseq *) logic pick;

  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  // reset in the first cycle
  always_comb if (init_reg) assume (rst);

  // The L1 accepts a miss only while misses and undelivered responses are fewer than three,
  // and loads the hit slot only while it is empty or draining (architecture, L2 pipeline and
  // L1 TLB), so a push always finds a place.
  always_comb begin
    if (!rst) begin
      assume (!(push && held_count == 2'd3));
      assume (!(hit_load && hit_valid && !hit_drain));
    end
  end

  // The per-core merge takes only the response it offers at the core port, as the arb proof
  // shows. Otherwise the offer is free, so a response may be passed over in any cycle.
  always_comb if (!rst && m_rsp_valid && m_rsp_ready) assume (m_rsp_offered);

  wire take = m_rsp_valid && m_rsp_ready;
  wire is_release = out_source == OUT_RELEASE0 || out_source == OUT_RELEASE1;
  wire [XRSP_W-1:0] release0 = release_word[0+:XRSP_W];
  wire [XRSP_W-1:0] release1 = release_word[XRSP_W+:XRSP_W];

  // reference: return buffer length, hit slot, and the offer kept while refused
  logic [1:0] length_reg;
  logic hit_full_reg;
  logic [XRSP_W-1:0] hit_saved_reg;
  logic hold_reg;
  logic [1:0] kept_source_reg;
  logic [XRSP_W-1:0] kept_rsp_reg;

  wire buffer_pop = take && out_source == OUT_HELD;
  wire hit_pop = take && out_source == OUT_HIT;

  always_ff @(posedge clk) begin
    if (rst) begin
      length_reg   <= '0;
      hit_full_reg <= 1'b0;
      hold_reg     <= 1'b0;
    end else begin
      length_reg <= length_reg + 2'(push) - 2'(buffer_pop);
      if (hit_load) hit_full_reg <= 1'b1;
      else if (hit_pop) hit_full_reg <= 1'b0;
      hold_reg <= m_rsp_valid && m_rsp_offered && !m_rsp_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_load) hit_saved_reg <= hit_word;
    kept_source_reg <= out_source;
    kept_rsp_reg    <= m_rsp;
  end

  // the followed push
  logic tracked_reg;
  logic [1:0] ahead_reg;
  logic [XRSP_W-1:0] tracked_word_reg;

  wire track = push && pick && !tracked_reg;
  wire at_head = tracked_reg && ahead_reg == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_reg <= 1'b0;
      ahead_reg   <= '0;
    end else if (track) begin
      tracked_reg      <= 1'b1;
      ahead_reg        <= length_reg - 2'(buffer_pop);
      tracked_word_reg <= push_word;
    end else if (buffer_pop) begin
      if (at_head) tracked_reg <= 1'b0;
      else if (tracked_reg) ahead_reg <= ahead_reg - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      // occupancy as the request port sees it
      assert (held_count == length_reg);
      assert (hit_valid == hit_full_reg);
      assert (length_reg <= 2'(PLACES));

      // something is offered exactly while something waits
      assert (m_rsp_valid == (hold_reg || release_due != '0 || length_reg != '0 || hit_full_reg));

      // an offer the core refused stays, with the same word unless it is a release
      if (hold_reg) begin
        assert (out_source == kept_source_reg);
        if (!is_release) assert (m_rsp == kept_rsp_reg);
      end

      // a due release first, then the return buffer, then the hit slot, also after a pass-over
      if (m_rsp_valid && !hold_reg) begin
        if (release_due != '0) assert (is_release);
        else if (length_reg != '0) assert (out_source == OUT_HELD);
        else assert (out_source == OUT_HIT);
      end

      // the release offered is due, and one on time goes ahead of a late one
      if (m_rsp_valid && !hold_reg && out_source == OUT_RELEASE0) begin
        assert (release_due[0]);
        assert (!(release_due[1] && !release_late[1] && release_late[0]));
      end
      if (m_rsp_valid && !hold_reg && out_source == OUT_RELEASE1) begin
        assert (release_due[1]);
        assert (!(release_due[0] && !release_late[0] && release_late[1]));
      end

      // words offered
      if (m_rsp_valid && out_source == OUT_HIT) assert (m_rsp == hit_saved_reg);
      if (m_rsp_valid && out_source == OUT_RELEASE0) assert (m_rsp == release0);
      if (m_rsp_valid && out_source == OUT_RELEASE1) assert (m_rsp == release1);
      if (m_rsp_valid && out_source == OUT_HELD) assert (length_reg != '0);
      if (m_rsp_valid && out_source == OUT_HELD && at_head) assert (m_rsp == tracked_word_reg);

      // the followed push is offered only after those ahead of it have left
      if (tracked_reg) assert (ahead_reg < length_reg);

      // exactly the source offered is released or drained when taken
      assert (hit_drain == hit_pop);
      assert (release_show[0] == (m_rsp_valid && out_source == OUT_RELEASE0));
      assert (release_show[1] == (m_rsp_valid && out_source == OUT_RELEASE1));
      assert (release_take == (release_show & {`GCR_MSHRS{m_rsp_ready}}));
    end
  end

  // induction strengthening: ring pointers and words against the reference
  function automatic logic [1:0] ring_add(input logic [1:0] base, input logic [1:0] step);
    logic [2:0] sum;
    sum = 3'(base) + 3'(step);
    return (sum >= 3'(PLACES)) ? 2'(sum - 3'(PLACES)) : 2'(sum);
  endfunction

  wire [1:0] slot = ring_add(held_read_reg, ahead_reg);
  wire [XRSP_W-1:0] slot_word = (slot == 2'd0) ? held_rsp0 : ((slot == 2'd1) ? held_rsp1 : held_rsp2);
  wire [XRSP_W-1:0] head_word = (held_read_reg == 2'd0) ? held_rsp0 :
      ((held_read_reg == 2'd1) ? held_rsp1 : held_rsp2);
  wire [2:0] occupied = (length_reg == 2'd0) ? 3'b000 :
      (length_reg == 2'd1) ? (3'b001 << held_read_reg) :
      (length_reg == 2'd2) ? ((3'b001 << held_read_reg) | (3'b001 << ring_add(held_read_reg, 2'd1))) :
      3'b111;

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (held_read_reg < 2'(PLACES));
      assert (held_write_reg == ring_add(held_read_reg, length_reg));
      assert (held_valid_reg == occupied);
      assert (out_hold_reg == hold_reg);
      if (hold_reg) assert (out_source_reg == kept_source_reg);
      if (hit_full_reg) assert (hit_rsp_reg == hit_saved_reg);
      if (tracked_reg) assert (slot_word == tracked_word_reg);
      if (hold_reg && kept_source_reg == OUT_HIT) assert (hit_full_reg && kept_rsp_reg == hit_saved_reg);
      if (hold_reg && kept_source_reg == OUT_HELD) assert (length_reg != '0 && kept_rsp_reg == head_word);
    end
  end

endmodule

bind gcr_l1ret gcr_l1ret_prop u_gcr_l1ret_prop (
    .clk           (clk),
    .rst           (rst),
    .hit_load      (hit_load),
    .hit_word      (hit_word),
    .push          (push),
    .push_word     (push_word),
    .release_due   (release_due),
    .release_late  (release_late),
    .release_word  (release_word),
    .release_show  (release_show),
    .release_take  (release_take),
    .m_rsp_valid   (m_rsp_valid),
    .m_rsp_ready   (m_rsp_ready),
    .m_rsp_offered (m_rsp_offered),
    .m_rsp         (m_rsp),
    .hit_valid     (hit_valid),
    .hit_drain     (hit_drain),
    .held_count    (held_count),
    .out_source    (out_source),
    .out_source_reg(out_source_reg),
    .out_hold_reg  (out_hold_reg),
    .hit_rsp_reg   (hit_rsp_reg),
    .held_read_reg (held_read_reg),
    .held_write_reg(held_write_reg),
    .held_valid_reg(held_valid_reg),
    .held_rsp0     (held_rsp_reg[0]),
    .held_rsp1     (held_rsp_reg[1]),
    .held_rsp2     (held_rsp_reg[2])
);
