// Circular priority find

module csl_stb2_find #(
    parameter int unsigned Width = 8,
    parameter bit Backward = 1'b0,
    parameter bit Above = 1'b0,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] req_i,
    input  logic [IndexW-1:0] start_i,
    input  logic [ Width-1:0] above_i,
    output logic              found_o,
    output logic [ Width-1:0] pick_o,
    output logic [IndexW-1:0] index_o
);

  // Keep the lowest set bit, with a prefix OR of logarithmic depth
  function automatic logic [Width-1:0] lowest(logic [Width-1:0] vector);
    logic [Width-1:0] lower;
    lower = vector << 1;
    for (int unsigned shift = 1; shift < Width; shift = shift * 2) begin
      lower = lower | (lower << shift);
    end
    return vector & ~lower;
  endfunction

  // Keep the highest set bit
  function automatic logic [Width-1:0] highest(logic [Width-1:0] vector);
    logic [Width-1:0] higher;
    higher = vector >> 1;
    for (int unsigned shift = 1; shift < Width; shift = shift * 2) begin
      higher = higher | (higher >> shift);
    end
    return vector & ~higher;
  endfunction

  // Encode a one-hot vector
  function automatic logic [IndexW-1:0] encode(logic [Width-1:0] onehot);
    logic [IndexW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      index = index | ({IndexW{onehot[i]}} & IndexW'(i));
    end
    return index;
  endfunction

  logic [Width-1:0] part;
  logic [Width-1:0] pick;

  assign found_o = |req_i;

  if (Backward) begin : g_backward
    // Take the last request below start_i, else the last request overall
    always_comb begin
      for (int unsigned i = 0; i < Width; i++) begin
        part[i] = req_i[i] && (IndexW'(i) < start_i);
      end
      pick = (|part) ? highest(part) : highest(req_i);
    end
  end else begin : g_forward
    // Take the first request at or above start_i, else the first overall.
    // With Above set, above_i gives the requests at or above the start.
    always_comb begin
      for (int unsigned i = 0; i < Width; i++) begin
        part[i] = req_i[i] && (Above ? above_i[i] : (IndexW'(i) >= start_i));
      end
      pick = (|part) ? lowest(part) : lowest(req_i);
    end
  end

  assign pick_o  = pick;
  assign index_o = encode(pick);

endmodule
