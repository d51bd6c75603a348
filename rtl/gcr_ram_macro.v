module gcr_ram_macro #(
    parameter MACRO_DEPTH = 64,
    parameter MACRO_WIDTH = 256
) (
    input  wire                           clk,
    input  wire                           en,
    input  wire                           we,
    input  wire [$clog2(MACRO_DEPTH)-1:0] addr,
    input  wire [        MACRO_WIDTH-1:0] wdata,
    output wire [        MACRO_WIDTH-1:0] rdata
);

  generate
    if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_64x25
      fakeram7_64x25 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
      fakeram7_64x28 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_32x46
      fakeram_32x46 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
