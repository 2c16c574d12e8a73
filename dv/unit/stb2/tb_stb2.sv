// STB2 unit testbench

module tb_stb2;
  import csl_pkg::*;

  logic clk;
  logic done_full;
  logic done_small;
  logic done_fenced;
  logic done_switched;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Full size and the small proof configuration, side by side
  tb_stb2_env #(
      .Cfg         (CslCfgA),
      .SeedOffset  (0),
      .Name        ("stb2 full"),
      .RandomCycles(6000)
  ) u_full (
      .clk_i (clk),
      .done_o(done_full)
  );

  tb_stb2_env #(
      .Cfg         (CslCfgFormal),
      .SeedOffset  (1),
      .Name        ("stb2 small"),
      .RandomCycles(4000)
  ) u_small (
      .clk_i (clk),
      .done_o(done_small)
  );

  // Full size under the two-bank map of a bank fence
  tb_stb2_env #(
      .Cfg         (CslCfgA),
      .BankMap     (MAP_FENCED),
      .SeedOffset  (2),
      .Name        ("stb2 fenced"),
      .RandomCycles(3000)
  ) u_fenced (
      .clk_i (clk),
      .done_o(done_fenced)
  );

  // Full size with the map changed after holds, as bank fences do
  tb_stb2_env #(
      .Cfg         (CslCfgA),
      .SwitchMap   (1'b1),
      .SeedOffset  (3),
      .Name        ("stb2 switched"),
      .RandomCycles(3000)
  ) u_switched (
      .clk_i (clk),
      .done_o(done_switched)
  );

  initial begin
    wait (done_full && done_small && done_fenced && done_switched);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "time-out");
  end

endmodule
