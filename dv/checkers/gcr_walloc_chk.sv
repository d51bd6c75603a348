`include "gcr_defs.vh"

module gcr_walloc_chk #(
    parameter int NWALKERS = 6
) (
    input logic clk,
    input logic rst,

    input logic [  `GCR_NBANKS*`GCR_MISS_ENTRIES-1:0] entry_queued,
    input logic [                    `GCR_NBANKS-1:0] grant_valid,
    input logic [                  `GCR_MENTRY_W-1:0] grant_entry,
    input logic [                       NWALKERS-1:0] m_walk_valid,
    input logic [                       NWALKERS-1:0] m_walk_ready,
    input logic [           NWALKERS*`GCR_WREQ_W-1:0] m_walk_req
);

  localparam int ENTRIES = `GCR_MISS_ENTRIES;

  // only the bank and entry of a request are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int slot_of(logic [`GCR_WREQ_W-1:0] req);
    return int'(req[`GCR_WREQ_BANK]) * ENTRIES + int'(req[`GCR_WREQ_ENTRY]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // one entry a cycle goes from queued to walking, and it is the one presented next
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant_valid))
  else $error("walloc: entries of two banks granted in one cycle");

  for (genvar b = 0; b < `GCR_NBANKS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (rst)
      grant_valid[b] |-> entry_queued[b*ENTRIES+int'(grant_entry)])
    else $error("walloc: bank %0d entry granted that is not queued", b);
  end

  // a walk is presented to one walker, for an entry no longer queued, until taken
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_walk_valid))
  else $error("walloc: walk presented to two walkers");

  for (genvar w = 0; w < NWALKERS; w++) begin : g_walker
    assert property (@(posedge clk) disable iff (rst)
      m_walk_valid[w] |-> !entry_queued[slot_of(m_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W])])
    else $error("walloc: walk presented for an entry still queued");

    assert property (@(posedge clk) disable iff (rst)
      m_walk_valid[w] && !m_walk_ready[w] |=> m_walk_valid[w])
    else $error("walloc: walk request %0d withdrawn before it was taken", w);
  end

endmodule

bind gcr_walloc gcr_walloc_chk #(
    .NWALKERS(NWALKERS)
) u_gcr_walloc_chk (
    .clk         (clk),
    .rst         (rst),
    .entry_queued(entry_queued),
    .grant_valid (grant_valid),
    .grant_entry (grant_entry),
    .m_walk_valid(m_walk_valid),
    .m_walk_ready(m_walk_ready),
    .m_walk_req  (m_walk_req)
);
