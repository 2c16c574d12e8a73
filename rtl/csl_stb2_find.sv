// Circular priority find

module csl_stb2_find #(
    parameter int unsigned Width = 8,
    parameter bit Backward = 1'b0,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] req_i,
    input  logic [IndexW-1:0] start_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  assign found_o = |req_i;

  if (Backward) begin : g_backward
    // Find the last request below start_i, else the last request overall
    logic [ Width-1:0] below;
    logic [IndexW-1:0] last_below;
    logic [IndexW-1:0] last_any;

    always_comb begin
      last_below = '0;
      last_any   = '0;
      for (int unsigned i = 0; i < Width; i++) begin
        below[i] = req_i[i] && (IndexW'(i) < start_i);
        if (below[i]) last_below = IndexW'(i);
        if (req_i[i]) last_any = IndexW'(i);
      end
    end

    assign index_o = (|below) ? last_below : last_any;
  end else begin : g_forward
    // Find the first request at or above start_i, else the first overall
    logic [ Width-1:0] above;
    logic [IndexW-1:0] first_above;
    logic [IndexW-1:0] first_any;

    always_comb begin
      first_above = '0;
      first_any   = '0;
      for (int i = Width - 1; i >= 0; i--) begin
        above[i] = req_i[i] && (IndexW'(i) >= start_i);
        if (above[i]) first_above = IndexW'(i);
        if (req_i[i]) first_any = IndexW'(i);
      end
    end

    assign index_o = (|above) ? first_above : first_any;
  end

endmodule
