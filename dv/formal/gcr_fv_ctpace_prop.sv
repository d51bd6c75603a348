`include "gcr_defs.vh"

module gcr_fv_ctpace_prop #(
    parameter NDOMAINS = 2
) (
    input wire clk,
    input wire rst,

    // request port and policy
    input wire [`GCR_DOM_W-1:0] req_domain,
    input wire [NDOMAINS-1:0] ct_enable,
    input wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,

    // mshr events
    input wire [`GCR_MSHRS-1:0] mshr_allocate,
    input wire [`GCR_MSHRS-1:0] mshr_busy,
    input wire rsp_hold,
    input wire rsp_index,
    input wire [`GCR_XRSP_W-1:0] rsp_word,
    input wire [`GCR_MSHRS-1:0] release_refetch,
    input wire [`GCR_MSHRS-1:0] release_show,
    input wire [2*`GCR_MSHRS-1:0] discards,
    input wire fence_hold,

    // core side of the l1
    input wire m_rsp_valid,
    input wire m_rsp_ready,
    input wire m_rsp_offered,
    input wire [`GCR_XRSP_W-1:0] m_rsp,
    input wire m_rsp_release,
    input wire m_rsp_blocked,
    input wire [`GCR_MSHRS-1:0] release_late,

    // state named by the helper invariants
    input wire [`GCR_MSHRS-1:0] mshr_paced,
    input wire [`GCR_MSHRS-1:0] mshr_held,
    input wire [`GCR_MSHRS-1:0] mshr_shown,
    input wire [`GCR_MSHRS-1:0] mshr_missed,
    input wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] remain,
    input wire out_hold,
    input wire [`GCR_MSHRS*`GCR_XRSP_W-1:0] held_word
);

  localparam DL_W = `GCR_CT_DL_W;
  localparam MSHRS = `GCR_MSHRS;

  // policy of the requesting domain at acceptance
  reg req_paced;
  reg [DL_W-1:0] req_deadline;
  integer d;

  always @(*) begin
    req_paced    = 1'b0;
    req_deadline = {DL_W{1'b0}};
    for (d = 0; d < NDOMAINS; d = d + 1) begin
      if (req_domain == d) begin
        req_paced    = ct_enable[d];
        req_deadline = ct_deadline[d*DL_W+:DL_W];
      end
    end
  end

  // the core port offered the previous response and the core did not take it
  reg offer_kept;
  reg first = 1'b1;

  // helper invariants of the l1 itself
  wire [MSHRS-1:0] open_paced = mshr_busy & mshr_paced & ~mshr_shown;
  integer h;

  always @(posedge clk) begin
    if (!first && !rst) begin
      assert (out_hold == offer_kept);
      for (h = 0; h < MSHRS; h = h + 1) begin
        if (mshr_busy[h] && (mshr_shown[h] || mshr_missed[h])) begin
          assert (remain[h*DL_W+:DL_W] == {DL_W{1'b0}});
        end
        if (mshr_held[h]) begin
          assert (mshr_paced[h]);
        end
      end
      // two open releases of the l1 never share a cycle
      if (open_paced[0] && open_paced[1] && remain[0+:DL_W] == remain[DL_W+:DL_W]) begin
        assert (remain[0+:DL_W] == {DL_W{1'b0}} && (mshr_missed[0] || mshr_missed[1]));
      end
    end
  end

  always @(posedge clk) begin
    first      <= 1'b0;
    offer_kept <= !rst && m_rsp_valid && m_rsp_offered && !m_rsp_ready;
  end

  // Per mshr: cycles since acceptance (saturating at the deadline), and whether a walk
  // result was held for release before its release cycle. A deadline below two puts the
  // release cycle at or before the first cycle after acceptance.
  wire [MSHRS-1:0] reached;
  wire [MSHRS-1:0] hold_part;

  genvar m;
  generate
    for (m = 0; m < MSHRS; m = m + 1) begin : g_mshr
      reg paced;
      reg [DL_W-1:0] deadline;
      reg [DL_W-1:0] age;
      reg past;
      reg in_time;
      reg [`GCR_XRSP_W-1:0] word;

      wire release_cycle = paced && age == deadline && !past;
      wire [`GCR_XRSP_W-1:0] word_now = held_word[m*`GCR_XRSP_W+:`GCR_XRSP_W];

      // the discard hold of an mshr ends in its release cycle if its result is held by then
      assign reached[m]   = deadline < 2 || age == deadline;
      assign hold_part[m] = mshr_busy[m] && discards[2*m+:2] == 2'd2 && !(mshr_held[m] && reached[m]);

      always @(posedge clk) begin
        if (rst) begin
          paced   <= 1'b0;
          in_time <= 1'b0;
        end else if (mshr_allocate[m]) begin
          paced    <= req_paced && req_deadline >= 2;
          deadline <= req_deadline;
          age      <= {{(DL_W - 1) {1'b0}}, 1'b1};
          past     <= 1'b0;
          in_time  <= 1'b0;
        end else begin
          if (age != deadline) begin
            age <= age + 1'b1;
          end else begin
            past <= 1'b1;
          end
          if (!mshr_busy[m]) begin
            paced <= 1'b0;
          end
          if (rsp_hold && rsp_index == m && age != deadline) begin
            in_time <= 1'b1;
            word    <= rsp_word;
          end
          if (release_refetch[m]) begin
            in_time <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (!first && !rst && release_show[m]) begin
          assert (mshr_held[m]);
        end
        // a held release is fetched again only before its release cycle
        if (!first && !rst && release_refetch[m]) begin
          assert (!reached[m]);
        end
        // helper invariants for every busy mshr, paced or not
        if (!first && !rst && mshr_busy[m]) begin
          if (deadline < 2) begin
            assert (remain[m*DL_W+:DL_W] == {DL_W{1'b0}});
          end else begin
            assert (age != {DL_W{1'b0}} && age <= deadline);
            assert (remain[m*DL_W+:DL_W] == deadline - age);
          end
        end
        if (!first && !rst && paced && mshr_busy[m]) begin
          // never offered before the release cycle
          if (age != deadline) begin
            assert (!release_show[m]);
          end
          // In the release cycle a result held in time is offered, unless the core refused
          // the response offered in the cycle before. A response that the merge passed over
          // does not delay it, and the release counts as late only when the port holds the
          // other L1's response.
          if (release_cycle && in_time && !offer_kept) begin
            assert (release_show[m]);
            assert (m_rsp_valid && m_rsp_release);
            assert (m_rsp == word);
            assert (release_late[m] == m_rsp_blocked);
          end
          // helper invariants for the induction
          assert (age != {DL_W{1'b0}} && age <= deadline && deadline >= 2);
          assert (mshr_paced[m]);
          assert (remain[m*DL_W+:DL_W] == deadline - age);
          if (!past) begin
            assert (!mshr_shown[m] && !mshr_missed[m]);
          end
          if (in_time) begin
            assert (mshr_held[m]);
            assert (mshr_shown[m] || word == word_now);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!first && !rst) begin
      assert (fence_hold == (hold_part != {MSHRS{1'b0}}));
    end
  end

endmodule

bind gcr_l1tlb gcr_fv_ctpace_prop #(
    .NDOMAINS(NDOMAINS)
) u_ctpace_prop (
    .clk            (clk),
    .rst            (rst),
    .req_domain     (req_domain),
    .ct_enable      (ct_enable),
    .ct_deadline    (ct_deadline),
    .mshr_allocate  (mshr_allocate),
    .mshr_busy      (mshr_busy),
    .rsp_hold       (rsp_hold),
    .rsp_index      (rsp_index),
    .rsp_word       (rsp_word),
    .release_refetch(release_refetch),
    .release_show   (release_show),
    .discards       ({mshr_discard_reg[1], mshr_discard_reg[0]}),
    .fence_hold     (fence_hold),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_ready    (m_rsp_ready),
    .m_rsp_offered  (m_rsp_offered),
    .m_rsp          (m_rsp),
    .m_rsp_release  (m_rsp_release),
    .m_rsp_blocked  (m_rsp_blocked),
    .release_late   (release_late),
    .mshr_paced     (mshr_paced),
    .mshr_held      (mshr_held),
    .mshr_shown     (mshr_shown_reg),
    .mshr_missed    (mshr_missed_reg),
    .remain         (ct_remain),
    .out_hold       (u_ret.out_hold_reg),
    .held_word      ({mshr_rsp_reg[1], mshr_rsp_reg[0]})
);
