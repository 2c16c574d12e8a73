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
  logic enable_unknown;
  logic write_unknown;
  logic may_write;

  // Treat an unknown control as a possible access, so that X reaches the
  // read data and the array instead of reading as an idle cycle
  assign enable_unknown = $isunknown(ce_in);
  assign write_unknown = (ce_in !== 1'b0) && $isunknown(we_in);
  assign may_write = (ce_in !== 1'b0) && (we_in !== 1'b0);

  // Write, or register the read word
  always_ff @(posedge clk) begin
    if (enable_unknown || write_unknown) begin
      rd_out <= 'x;
      if (may_write) begin
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < Words; word++) begin
            mem[word] <= 'x;
          end
        end else begin
          mem[addr_in] <= 'x;
        end
      end
    end else if (ce_in) begin
      if (we_in) begin
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < Words; word++) begin
            mem[word] <= 'x;
          end
        end else begin
          mem[addr_in] <= wd_in;
        end
      end else begin
        rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
      end
    end
  end

endmodule
