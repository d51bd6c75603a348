module gcr_ram #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;
  localparam MACRO_KINDS = 10;

  // macro shapes, one-port fakeram macros of the PDK
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 64;
        1: macro_depth = 64;
        2: macro_depth = 64;
        3: macro_depth = 64;
        4: macro_depth = 128;
        5: macro_depth = 256;
        6: macro_depth = 256;
        7: macro_depth = 256;
        8: macro_depth = 2048;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        8: macro_width = 39;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_count;
    input integer kind;
    input integer depth;
    input integer width;
    begin
      macro_count = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind));
    end
  endfunction

  // depth of the shallowest shape that leaves no whole word unused, or of the
  // shallowest shape of all when none is that shallow
  function integer fit_depth;
    input integer depth;
    integer kind;
    integer rounded;
    begin
      rounded = 1;
      while (rounded < depth) begin
        rounded = rounded * 2;
      end
      fit_depth = macro_depth(0);
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        if (macro_depth(kind) < fit_depth) begin
          fit_depth = macro_depth(kind);
        end
      end
      if (fit_depth < rounded) begin
        fit_depth = rounded;
      end
    end
  endfunction

  // take a shape no deeper than the array needs, because a deeper one leaves words
  // unused, then the fewest macros, then the fewest macro bits, because every macro
  // adds a halo and pin access
  function integer best_macro;
    input integer depth;
    input integer width;
    integer kind;
    integer count;
    integer bits;
    integer best_count;
    integer best_bits;
    begin
      best_macro = -1;
      best_count = 0;
      best_bits  = 0;
      for (kind = 0; kind < MACRO_KINDS; kind = kind + 1) begin
        count = macro_count(kind, depth, width);
        bits  = count * macro_depth(kind) * macro_width(kind);
        if (macro_depth(kind) <= fit_depth(depth) &&
            (best_macro < 0 || count < best_count || (count == best_count && bits < best_bits))) begin
          best_macro = kind;
          best_count = count;
          best_bits  = bits;
        end
      end
    end
  endfunction

  generate
    if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      localparam MACRO = best_macro(DEPTH, WIDTH);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_WIDTH = COLS * MACRO_WIDTH;
      localparam ROW_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_ADDR_W-1:0] row;
      wire [ROW_WIDTH-1:0] row_wdata;
      // padding columns of the last macro are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROWS*ROW_WIDTH-1:0] row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
        assign macro_addr = addr;
        assign row = 1'b0;
      end else begin : g_short
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
      end

      // unused columns of the last macro are written with zeros
      if (ROW_WIDTH > WIDTH) begin : g_pad
        assign row_wdata = {{(ROW_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign row_wdata = wdata;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en = en && (row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          gcr_ram_macro #(
              .MACRO_DEPTH(MACRO_DEPTH),
              .MACRO_WIDTH(MACRO_WIDTH)
          ) u_macro (
              .clk  (clk),
              .en   (row_en),
              .we   (we),
              .addr (macro_addr),
              .wdata(row_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[r*ROW_WIDTH+c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // row select of the last read, registered with the macro outputs
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_ADDR_W-1:0] row_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            row_reg <= row;
          end
        end

        assign rdata = row_rdata[row_reg*ROW_WIDTH+:WIDTH];
      end else begin : g_one_row_out
        assign rdata = row_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
