`include "gcr_defs.vh"

module gcr_walk_ad (
    input wire clk,
    input wire rst,

    // one update: the pte address, the value the walk used and the bits to set
    input  wire                      s_start,
    input  wire [     `GCR_PA_W-1:0] s_addr,
    input  wire [`GCR_PTE_WIDTH-1:0] s_value,
    input  wire [`GCR_PTE_WIDTH-1:0] s_set,
    input  wire                      stale,
    // a changed pte that is a leaf passing the same checks, from the walker's pte checks
    input  wire                      recheck_ok,
    output wire                      m_busy,
    output wire                      m_done,
    output wire [               1:0] m_outcome,
    output wire [`GCR_PTE_WIDTH-1:0] m_value,

    // exclusive read
    output wire                      m_ar_valid,
    input  wire                      m_ar_ready,
    output wire [     `GCR_PA_W-1:0] m_ar_addr,
    input  wire                      m_r_valid,
    output wire                      m_r_ready,
    input  wire [`GCR_PTE_WIDTH-1:0] m_r_data,
    input  wire [               1:0] m_r_resp,

    // exclusive write
    output wire                      m_aw_valid,
    input  wire                      m_aw_ready,
    output wire [     `GCR_PA_W-1:0] m_aw_addr,
    output wire [`GCR_PTE_WIDTH-1:0] m_aw_data,
    input  wire                      m_b_valid,
    output wire                      m_b_ready,
    input  wire [               1:0] m_b_resp,

    // events
    output wire m_write_out,
    output wire m_ev_adwrite,
    output wire m_ev_adretry
);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] AD_IDLE = 3'd0;
  localparam [STATE_W-1:0] AD_READ = 3'd1;
  localparam [STATE_W-1:0] AD_READ_WAIT = 3'd2;
  localparam [STATE_W-1:0] AD_WRITE = 3'd3;
  localparam [STATE_W-1:0] AD_WRITE_WAIT = 3'd4;
  localparam [STATE_W-1:0] AD_END = 3'd5;

  localparam [1:0] OUT_OK = 2'd0;
  localparam [1:0] OUT_FAULT = 2'd1;
  localparam [1:0] OUT_RETRY = 2'd2;
  localparam [1:0] OUT_ABORT = 2'd3;

  reg  [       STATE_W-1:0] state_reg;
  reg  [       STATE_W-1:0] state_next;
  reg  [               1:0] outcome_reg;
  reg  [               1:0] outcome_next;
  reg                       changed_reg;
  reg                       changed_next;
  reg                       lost_reg;
  reg                       lost_next;
  reg  [     `GCR_PA_W-1:0] addr_reg;
  reg  [`GCR_PTE_WIDTH-1:0] value_reg;
  reg  [`GCR_PTE_WIDTH-1:0] value_next;
  reg  [`GCR_PTE_WIDTH-1:0] set_reg;
  reg                       adwrite_next;
  reg                       adretry_next;

  wire                      r_exokay = (m_r_resp == `GCR_RESP_EXOKAY);
  wire                      r_same = (m_r_data == value_reg);
  wire                      b_exokay = (m_b_resp == `GCR_RESP_EXOKAY);
  wire                      b_lost = (m_b_resp == `GCR_RESP_OKAY);

  always @* begin
    state_next   = state_reg;
    outcome_next = outcome_reg;
    changed_next = changed_reg;
    lost_next    = lost_reg;
    value_next   = value_reg;
    adwrite_next = 1'b0;
    adretry_next = 1'b0;

    case (state_reg)
      AD_IDLE: begin
        if (s_start) begin
          changed_next = 1'b0;
          lost_next    = 1'b0;
          value_next   = s_value;
          state_next   = AD_READ;
        end
      end

      // a stale walk issues no new exclusive access
      AD_READ: begin
        if (stale) begin
          outcome_next = OUT_ABORT;
          state_next   = AD_END;
        end else if (m_ar_ready) begin
          state_next = AD_READ_WAIT;
        end
      end

      // RRESP OKAY to an exclusive read means no exclusive support there
      AD_READ_WAIT: begin
        if (m_r_valid) begin
          state_next = AD_END;
          if (stale) begin
            outcome_next = OUT_ABORT;
          end else if (!r_exokay) begin
            outcome_next = OUT_FAULT;
          end else if (r_same) begin
            state_next = AD_WRITE;
          end else if (!changed_reg && recheck_ok) begin
            adretry_next = 1'b1;
            changed_next = 1'b1;
            value_next   = m_r_data;
            state_next   = AD_WRITE;
          end else begin
            adretry_next = 1'b1;
            outcome_next = OUT_RETRY;
          end
        end
      end

      AD_WRITE: begin
        if (stale) begin
          outcome_next = OUT_ABORT;
          state_next   = AD_END;
        end else if (m_aw_ready) begin
          state_next = AD_WRITE_WAIT;
        end
      end

      // an issued write is seen through to its response, stale or not
      AD_WRITE_WAIT: begin
        if (m_b_valid) begin
          state_next   = AD_END;
          adwrite_next = b_exokay;
          if (stale) begin
            outcome_next = OUT_ABORT;
          end else if (b_exokay) begin
            outcome_next = OUT_OK;
            value_next   = value_reg | set_reg;
          end else if (b_lost && !lost_reg) begin
            adretry_next = 1'b1;
            lost_next    = 1'b1;
            state_next   = AD_READ;
          end else if (b_lost) begin
            adretry_next = 1'b1;
            outcome_next = OUT_RETRY;
          end else begin
            outcome_next = OUT_FAULT;
          end
        end
      end

      AD_END: begin
        state_next = AD_IDLE;
      end

      default: begin
        state_next = AD_IDLE;
      end
    endcase
  end

  // control state
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= AD_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // update data
  always @(posedge clk) begin
    outcome_reg <= outcome_next;
    changed_reg <= changed_next;
    lost_reg    <= lost_next;
    value_reg   <= value_next;
    if (s_start && state_reg == AD_IDLE) begin
      addr_reg <= s_addr;
      set_reg  <= s_set;
    end
  end

  // outputs
  assign m_busy       = (state_reg != AD_IDLE);
  assign m_done       = (state_reg == AD_END);
  assign m_outcome    = outcome_reg;
  assign m_value      = value_reg;

  assign m_ar_valid   = (state_reg == AD_READ) && !stale;
  assign m_ar_addr    = addr_reg;
  assign m_r_ready    = (state_reg == AD_READ_WAIT);

  assign m_aw_valid   = (state_reg == AD_WRITE) && !stale;
  assign m_aw_addr    = addr_reg;
  assign m_aw_data    = value_reg | set_reg;
  assign m_b_ready    = (state_reg == AD_WRITE_WAIT);

  assign m_write_out  = (state_reg == AD_WRITE_WAIT);
  // events in the cycle of their response
  assign m_ev_adwrite = adwrite_next;
  assign m_ev_adretry = adretry_next;

endmodule
