`include "gcr_defs.vh"

module gcr_l1ret_chk (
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
    input logic [`GCR_XRSP_W-1:0] m_rsp,
    input logic                   hit_valid,
    input logic                   hit_drain,
    input logic [            1:0] held_count,
    input logic [            1:0] out_source
);

  localparam int XRSP_W = `GCR_XRSP_W;
  localparam int PLACES = 3;

  localparam logic [1:0] OUT_HIT = 2'd0;
  localparam logic [1:0] OUT_HELD = 2'd1;
  localparam logic [1:0] OUT_RELEASE0 = 2'd2;
  localparam logic [1:0] OUT_RELEASE1 = 2'd3;

  wire take = m_rsp_valid && m_rsp_ready;
  wire is_release = out_source == OUT_RELEASE0 || out_source == OUT_RELEASE1;
  wire buffer_pop = take && out_source == OUT_HELD;
  wire hit_pop = take && out_source == OUT_HIT;

  // shadow return buffer in push order, hit slot, and the offer kept while not taken
  logic [XRSP_W-1:0] buffer_reg[PLACES];
  int length_reg;
  logic hit_full_reg;
  logic [XRSP_W-1:0] hit_saved_reg;
  logic hold_reg;
  logic [1:0] kept_source_reg;
  logic [XRSP_W-1:0] kept_rsp_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      length_reg   <= 0;
      hit_full_reg <= 1'b0;
      hold_reg     <= 1'b0;
    end else begin
      if (buffer_pop) begin
        for (int i = 0; i < PLACES - 1; i++) buffer_reg[i] <= buffer_reg[i+1];
      end
      if (push && length_reg - int'(buffer_pop) < PLACES) begin
        buffer_reg[length_reg-int'(buffer_pop)] <= push_word;
      end
      length_reg <= length_reg + int'(push) - int'(buffer_pop);
      if (hit_load) hit_full_reg <= 1'b1;
      else if (hit_pop) hit_full_reg <= 1'b0;
      hold_reg <= m_rsp_valid && !m_rsp_ready;
    end
    if (hit_load) hit_saved_reg <= hit_word;
    kept_source_reg <= out_source;
    kept_rsp_reg    <= m_rsp;
  end

  // the L1 keeps a place for every response and loads the hit slot only when it is free
  assert property (@(posedge clk) disable iff (rst) push |-> length_reg < PLACES)
  else $error("l1ret: return buffer push without a place");

  assert property (@(posedge clk) disable iff (rst) hit_load |-> !hit_full_reg || hit_pop)
  else $error("l1ret: hit slot loaded over an undelivered hit");

  // occupancy as the request port sees it
  assert property (@(posedge clk) disable iff (rst)
    int'(held_count) == length_reg && hit_valid == hit_full_reg)
  else $error("l1ret: occupancy differs from the responses not yet taken");

  // something is offered exactly while something waits. the sampled reset is part of the
  // property because disable iff sees reset as it is after the edge, so a one-cycle reset
  // would otherwise be checked against shadow state that the same edge clears
  assert property (@(posedge clk) disable iff (rst)
    rst || m_rsp_valid == (hold_reg || release_due != '0 || length_reg != 0 || hit_full_reg))
  else $error("l1ret: response valid differs from the responses waiting");

  // an offer not taken stays, with the same word unless it is a release
  assert property (@(posedge clk) disable iff (rst)
    hold_reg |-> out_source == kept_source_reg && (is_release || m_rsp == kept_rsp_reg))
  else $error("l1ret: response changed before it was taken");

  // a due release first, then the return buffer, then the hit slot
  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !hold_reg |-> (release_due != '0) ? is_release :
      ((length_reg != 0) ? out_source == OUT_HELD : out_source == OUT_HIT))
  else $error("l1ret: response offered out of order");

  // the release offered is due, one on time ahead of a late one
  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !hold_reg && out_source == OUT_RELEASE0 |->
      release_due[0] && !(release_due[1] && !release_late[1] && release_late[0]))
  else $error("l1ret: release 0 offered ahead of an on-time release");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !hold_reg && out_source == OUT_RELEASE1 |->
      release_due[1] && !(release_due[0] && !release_late[0] && release_late[1]))
  else $error("l1ret: release 1 offered ahead of an on-time release");

  // words offered: the hit slot, the oldest held response, or the release
  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_HIT |-> m_rsp == hit_saved_reg)
  else $error("l1ret: hit response differs from the one loaded");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_HELD |-> length_reg != 0 && m_rsp == buffer_reg[0])
  else $error("l1ret: held response out of push order");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_RELEASE0 |-> m_rsp == release_word[0+:XRSP_W])
  else $error("l1ret: release 0 word differs");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_RELEASE1 |-> m_rsp == release_word[XRSP_W+:XRSP_W])
  else $error("l1ret: release 1 word differs");

  // exactly the source offered is released or drained when taken
  assert property (@(posedge clk) disable iff (rst)
    hit_drain == hit_pop &&
    release_show == {m_rsp_valid && out_source == OUT_RELEASE1,
                     m_rsp_valid && out_source == OUT_RELEASE0} &&
    release_take == (release_show & {`GCR_MSHRS{m_rsp_ready}}))
  else $error("l1ret: taken response not removed from its source exactly once");

endmodule

bind gcr_l1ret gcr_l1ret_chk u_gcr_l1ret_chk (
    .clk         (clk),
    .rst         (rst),
    .hit_load    (hit_load),
    .hit_word    (hit_word),
    .push        (push),
    .push_word   (push_word),
    .release_due (release_due),
    .release_late(release_late),
    .release_word(release_word),
    .release_show(release_show),
    .release_take(release_take),
    .m_rsp_valid (m_rsp_valid),
    .m_rsp_ready (m_rsp_ready),
    .m_rsp       (m_rsp),
    .hit_valid   (hit_valid),
    .hit_drain   (hit_drain),
    .held_count  (held_count),
    .out_source  (out_source)
);
