// SRAM macro model, 64 words of 256 bits

module fakeram7_64x256 #(
    localparam int unsigned Words = 64,
    localparam int unsigned Bits = 256,
    localparam int unsigned AddrBits = 6
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [    Bits-1:0] wd_in,
    output logic [    Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  // Write, or register the read word
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
