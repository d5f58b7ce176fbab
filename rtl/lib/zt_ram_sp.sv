// Single-port RAM wrapper

module zt_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Map to a macro, or to flops at 4,096 bits or less
  if (DEPTH == 256 && WIDTH == 128) begin : g_macro_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_macro_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH * WIDTH <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (ce && we) mem_q[addr] <= wdata;
      if (ce && !we) rdata_q <= mem_q[addr];
    end

    assign rdata = rdata_q;
  end else begin : g_unsupported
    $error("zt_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
