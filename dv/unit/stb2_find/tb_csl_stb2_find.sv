// Circular priority find testbench

module tb_csl_stb2_find;

  localparam int unsigned MaxWidth = 224;
  localparam int unsigned Cases = 4;
  localparam int unsigned RandomRuns = 20000;

  // Widths of STB2 (entries, and parts of entries) and two small ones
  localparam int unsigned Widths[Cases] = '{8, 6, 112, 224};

  logic [MaxWidth-1:0] req;
  logic [7:0] start;
  logic [Cases-1:0] found_forward;
  logic [Cases-1:0] found_backward;
  logic [Cases-1:0][7:0] index_forward;
  logic [Cases-1:0][7:0] index_backward;
  logic [Cases-1:0] found_above;
  logic [Cases-1:0][7:0] index_above;
  logic [MaxWidth-1:0] above;
  int unsigned checks;

  always_comb begin
    for (int unsigned i = 0; i < MaxWidth; i++) above[i] = i >= 32'(start);
  end
  int unsigned wrapped;

  for (genvar c = 0; c < Cases; c++) begin : g_case
    localparam int unsigned Width = Widths[c];
    localparam int unsigned IndexW = $clog2(Width);
    logic [IndexW-1:0] forward_index;
    logic [IndexW-1:0] backward_index;

    csl_stb2_find #(
        .Width   (Width),
        .Backward(1'b0)
    ) u_forward (
        .req_i  (req[Width-1:0]),
        .start_i(start[IndexW-1:0]),
        .above_i('0),
        .found_o(found_forward[c]),
        .index_o(forward_index)
    );

    csl_stb2_find #(
        .Width   (Width),
        .Backward(1'b1)
    ) u_backward (
        .req_i  (req[Width-1:0]),
        .start_i(start[IndexW-1:0]),
        .above_i('0),
        .found_o(found_backward[c]),
        .index_o(backward_index)
    );

    // Forward find with the start given as a mask
    logic [IndexW-1:0] above_index;

    csl_stb2_find #(
        .Width   (Width),
        .Backward(1'b0),
        .Above   (1'b1)
    ) u_above (
        .req_i  (req[Width-1:0]),
        .start_i('0),
        .above_i(above[Width-1:0]),
        .found_o(found_above[c]),
        .index_o(above_index)
    );

    assign index_above[c] = 8'(above_index);
    assign index_forward[c] = 8'(forward_index);
    assign index_backward[c] = 8'(backward_index);
  end

  // First request at or above start, else the first overall
  function automatic int first_from(logic [MaxWidth-1:0] vector, int width, int from);
    for (int i = from; i < width; i++) if (vector[i]) return i;
    for (int i = 0; i < width; i++) if (vector[i]) return i;
    return -1;
  endfunction

  // Last request below start, else the last overall
  function automatic int last_below(logic [MaxWidth-1:0] vector, int width, int below);
    for (int i = below - 1; i >= 0; i--) if (vector[i]) return i;
    for (int i = width - 1; i >= 0; i--) if (vector[i]) return i;
    return -1;
  endfunction

  task automatic check(int c);
    int width;
    int forward;
    int backward;
    width = Widths[c];
    forward = first_from(req, width, start);
    backward = last_below(req, width, start);
    if (found_forward[c] != (forward >= 0) || found_backward[c] != (backward >= 0))
      $fatal(
          1,
          "width %0d: req %h start %0d: found %b/%b, expected %b",
          width,
          req & ((MaxWidth'(1) << width) - 1),
          start,
          found_forward[c],
          found_backward[c],
          forward >= 0
      );
    if (forward >= 0 && index_forward[c] != 8'(forward))
      $fatal(
          1,
          "width %0d forward: req %h start %0d: index %0d, expected %0d",
          width,
          req & ((MaxWidth'(1) << width) - 1),
          start,
          index_forward[c],
          forward
      );
    if (backward >= 0 && index_backward[c] != 8'(backward))
      $fatal(
          1,
          "width %0d backward: req %h start %0d: index %0d, expected %0d",
          width,
          req & ((MaxWidth'(1) << width) - 1),
          start,
          index_backward[c],
          backward
      );
    if (found_above[c] != (forward >= 0) || (forward >= 0 && index_above[c] != 8'(forward)))
      $fatal(
          1,
          "width %0d with a start mask: req %h start %0d: found %b index %0d, expected %0d",
          width,
          req & ((MaxWidth'(1) << width) - 1),
          start,
          found_above[c],
          index_above[c],
          forward
      );
    if (forward >= 0 && forward < start) wrapped++;
    checks++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks  = 0;
    wrapped = 0;

    // Every request vector and start of the small widths
    for (int c = 0; c < 2; c++) begin
      for (int unsigned vector = 0; vector < (1 << Widths[c]); vector++) begin
        for (int unsigned from = 0; from < Widths[c]; from ++) begin
          req   = MaxWidth'(vector);
          start = 8'(from);
          #1;
          check(c);
        end
      end
    end
    $display("stb2_find: small widths done, %0d checks", checks);

    // Sparse and dense random vectors on the STB2 widths
    for (int run = 0; run < RandomRuns; run++) begin
      int unsigned density;
      density = $urandom_range(1, 4);
      for (int i = 0; i < MaxWidth; i++) req[i] = ($urandom_range(0, 99) < density * density * 6);
      for (int c = 2; c < Cases; c++) begin
        start = 8'($urandom_range(0, Widths[c] - 1));
        #1;
        check(c);
      end
    end
    $display("stb2_find: %0d checks, %0d forward picks wrapped below the start", checks, wrapped);
    if (wrapped == 0) $fatal(1, "stb2_find: no pick wrapped below the start");
    $display("TEST PASSED");
    $finish;
  end

endmodule
