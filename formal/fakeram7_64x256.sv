// SRAM macro model for the bank proofs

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

  // Keep only the words of addresses 0 and 32, the two alias sets that the bank harness uses. Words
  // of flops cost the solver far less than a memory of 64 words.
  logic [Bits-1:0] word_q[2];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        word_q[addr_in[AddrBits-1]] <= wd_in;
      end else begin
        rd_out <= word_q[addr_in[AddrBits-1]];
      end
    end
  end

  // Reach no other word
  a_macro_range :
  assert property (@(posedge clk) !ce_in || (addr_in[AddrBits-2:0] == '0));

endmodule
