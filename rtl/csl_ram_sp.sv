// Single-port RAM wrapper

module csl_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroAddrW = 6;
  localparam int unsigned MacroWidthLog = 8;
  localparam int unsigned MacroWidth = 1 << MacroWidthLog;
  localparam int unsigned Columns = (Width + MacroWidth - 1) >> MacroWidthLog;
  localparam int unsigned PaddedW = Columns * MacroWidth;

  if (Depth * Width > FlopLimit) begin : g_macro
    if (Depth > MacroDepth) begin : g_depth_check
      $error("csl_ram_sp: Depth %0d exceeds one macro", Depth);
    end

    logic [MacroAddrW-1:0] macro_addr;
    logic [PaddedW-1:0] wdata_padded;
    // Pad bits above Width are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr   = MacroAddrW'(addr_i);
    assign wdata_padded = PaddedW'(wdata_i);

    // Place one macro per 256-bit column
    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
          .rd_out (rdata_padded[column*MacroWidth+:MacroWidth])
      );
    end

    assign rdata_o = rdata_padded[Width-1:0];
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];

    // Write, or register the read word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
