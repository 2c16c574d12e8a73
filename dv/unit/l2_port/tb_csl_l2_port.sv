// L2 port testbench

`timescale 1ns / 1ps

module tb_csl_l2_port;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int Banks = SLICES;
  localparam int ProbeBound = 200;
  localparam int LinkBound = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic l2_req_valid;
  logic l2_req_ready;
  csl_l2_req_t l2_req;
  logic l2_rsp_valid;
  logic l2_rsp_ready;
  csl_l2_rsp_t l2_rsp;
  logic probe_ack;
  logic link_active;
  logic link_ready;
  logic link_up;
  logic read_valid;
  logic read_ready;
  csl_l2_req_t read;
  logic write_valid;
  logic write_ready;
  csl_l2_req_t write;
  logic fill_valid;
  logic fill_ready;
  csl_l2_rsp_t fill;
  logic write_ack;
  logic write_error;
  logic [Banks-1:0] probe_valid;
  csl_probe_t [Banks-1:0] probe;
  logic [Banks-1:0] probe_ready;
  logic [Banks-1:0] probe_done;

  csl_l2_port #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .l2_req_valid_o(l2_req_valid),
      .l2_req_ready_i(l2_req_ready),
      .l2_req_o      (l2_req),
      .l2_rsp_valid_i(l2_rsp_valid),
      .l2_rsp_ready_o(l2_rsp_ready),
      .l2_rsp_i      (l2_rsp),
      .probe_ack_o   (probe_ack),
      .link_active_o (link_active),
      .link_ready_i  (link_ready),
      .link_up_o     (link_up),
      .read_valid_i  (read_valid),
      .read_ready_o  (read_ready),
      .read_i        (read),
      .write_valid_i (write_valid),
      .write_ready_o (write_ready),
      .write_i       (write),
      .fill_valid_o  (fill_valid),
      .fill_ready_i  (fill_ready),
      .fill_o        (fill),
      .write_ack_o   (write_ack),
      .write_error_o (write_error),
      .probe_valid_o (probe_valid),
      .probe_o       (probe),
      .probe_ready_i (probe_ready),
      .probe_done_i  (probe_done),
      .bank_map_i    (MAP_FULL)
  );

  always #5 clk = ~clk;

  // Reference state
  longint cycle;
  csl_l2_req_t expected_requests[$];
  longint write_sent;
  longint write_seen;
  csl_probe_t probes_owed[$];
  longint probe_taken_cycle[$];
  bit link_low_seen;
  bit link_was_active;
  int last_grant;
  bit read_taken;
  bit write_taken;
  bit response_taken;
  bit bank_busy[Banks];
  longint bank_done_at[Banks];
  int probe_bank_expected;

  // Controls and statistics
  int req_ready_percent;
  int rsp_percent;
  int fill_ready_percent;
  int probe_ready_percent;
  int source_percent;
  int count_reads;
  int count_writes;
  int count_fills;
  int count_acks;
  int count_probes;

  function automatic void fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    $fatal(1, "l2 port testbench mismatch");
  endfunction

  function automatic int bank_of_line(line_t line);
    return int'(line[1:0]);
  endfunction

  // Check every cycle and advance the reference
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (link_active || l2_rsp_ready || read_ready || write_ready || probe_ack) begin
        fail("port active in reset");
      end
      expected_requests.delete();
      probes_owed.delete();
      probe_taken_cycle.delete();
      link_low_seen = 1'b0;
      link_was_active = 1'b0;
      write_seen = 0;
      last_grant = -1;
      read_taken = 1'b0;
      write_taken = 1'b0;
      response_taken = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        bank_busy[b] = 1'b0;
      end
    end else begin
      // Link: active only after link-ready was seen low, requests only once up
      if (link_active && !link_was_active && !link_low_seen) begin
        fail("link_active_o rose before link-ready was seen low");
      end
      if (!link_ready) begin
        link_low_seen = 1'b1;
      end
      if (link_was_active && !link_active) begin
        fail("link_active_o fell outside reset");
      end
      link_was_active = link_active;
      if ((read_ready || write_ready || l2_req_valid || l2_rsp_ready) && !(link_active && link_up))
          begin
        fail("transfer before the link is up");
      end

      // Requests leave in the order the port took them
      if (l2_req_valid && l2_req_ready) begin
        if (expected_requests.size() == 0) begin
          fail("request from nowhere");
        end
        if (l2_req != expected_requests[0]) begin
          fail($sformatf(
               "request %s line %h, expected %s line %h",
               l2_req.op.name(),
               l2_req.line,
               expected_requests[0].op.name(),
               expected_requests[0].line
               ));
        end
        if (l2_req.op == L2_WRITE) begin
          if (l2_req.data[0] != 8'(write_seen)) begin
            fail("WRITEs reordered");
          end
          write_seen++;
        end
        void'(expected_requests.pop_front());
      end
      if (read_ready && write_ready) begin
        fail("both sources granted");
      end
      if (read_valid && write_valid && (read_ready || write_ready) &&
          (int'(write_ready) == last_grant)) begin
        fail("one source granted twice while the other waited");
      end
      if (read_valid && write_valid && !read_ready && !write_ready && link_up &&
          (!l2_req_valid || l2_req_ready)) begin
        fail("no grant with both sources waiting and room");
      end
      read_taken = read_valid && read_ready;
      write_taken = write_valid && write_ready;
      response_taken = l2_rsp_valid && l2_rsp_ready;
      if (read_taken) begin
        expected_requests.push_back(read);
        count_reads++;
        last_grant = 0;
      end
      if (write_taken) begin
        expected_requests.push_back(write);
        write_sent++;
        count_writes++;
        last_grant = 1;
      end

      // Responses go by kind
      if (l2_rsp_valid) begin
        unique case (l2_rsp.op)
          L2_FILL: begin
            if (!fill_valid || fill != l2_rsp || l2_rsp_ready != fill_ready) begin
              fail("FILL not passed to the MSHRs");
            end
            count_fills += int'(fill_ready);
          end
          L2_WRITE_ACK: begin
            if (!write_ack || write_error != l2_rsp.error || !l2_rsp_ready) begin
              fail("WRITE_ACK not passed on");
            end
            count_acks++;
          end
          L2_PROBE: begin
            if (l2_rsp_ready) begin
              csl_probe_t p;
              p.line = l2_rsp.line;
              p.alias_bits = l2_rsp.alias_bits;
              probes_owed.push_back(p);
              probe_taken_cycle.push_back(cycle);
              count_probes++;
            end
          end
          default: fail("AMO_RESP sent by the testbench");
        endcase
        if (l2_rsp.op != L2_FILL && fill_valid) begin
          fail("fill_valid_o without a FILL");
        end
        if (l2_rsp.op != L2_WRITE_ACK && write_ack) begin
          fail("write_ack_o without a WRITE_ACK");
        end
      end else if (fill_valid || write_ack) begin
        fail("response passed on without a response");
      end

      // Probes reach the bank of their line and are acknowledged in order
      for (int b = 0; b < Banks; b++) begin
        if (probe_valid[b]) begin
          if (probes_owed.size() == 0 || b != bank_of_line(
                  probes_owed[0].line
              ) || probe[b] != probes_owed[0]) begin
            fail($sformatf("probe on bank %0d is not the oldest owed probe", b));
          end
          if (probe_ready[b]) begin
            bank_busy[b] = 1'b1;
            bank_done_at[b] = cycle + 1 + longint'($urandom_range(4, 0));
          end
        end
        if (probe_done[b]) begin
          bank_busy[b] = 1'b0;
        end
      end
      if (probe_ack) begin
        if (probes_owed.size() == 0) begin
          fail("probe ack without a probe");
        end
        void'(probes_owed.pop_front());
        void'(probe_taken_cycle.pop_front());
      end
      if (probe_taken_cycle.size() != 0 && cycle - probe_taken_cycle[0] > ProbeBound) begin
        fail("probe not acknowledged in time");
      end
    end
  end

  // L2: link-ready follows link-active, request ready, responses
  csl_l2_rsp_t response_next;
  bit response_hold;
  int link_delay;
  logic [7:0] write_count;
  line_t probe_lines[4];

  always @(negedge clk) begin
    if (!link_active) begin
      if (link_ready && link_delay-- <= 0) begin
        link_ready <= 1'b0;
        link_delay = $urandom_range(LinkBound, 0);
      end
    end else if (!link_ready && link_delay-- <= 0) begin
      link_ready <= 1'b1;
      link_delay = $urandom_range(LinkBound, 0);
    end
    l2_req_ready <= $urandom_range(99, 0) < req_ready_percent;
    if (!l2_rsp_valid || response_taken || !link_up) begin
      l2_rsp_valid <= link_up && ($urandom_range(99, 0) < rsp_percent);
      response_next = '0;
      response_next.data = {16{$urandom}};
      response_next.mshr_id = mshr_id_t'($urandom);
      response_next.error = $urandom_range(9, 0) == 0;
      response_next.line = probe_lines[$urandom_range(3, 0)];
      response_next.alias_bits = ALIAS_W'($urandom);
      unique case ($urandom_range(
          2, 0
      ))
        0: response_next.op = L2_FILL;
        1: response_next.op = L2_WRITE_ACK;
        default: response_next.op = L2_PROBE;
      endcase
      l2_rsp <= response_next;
    end
    fill_ready <= $urandom_range(99, 0) < fill_ready_percent;
  end

  // Banks take probes and finish them a few cycles later
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    always @(negedge clk) begin
      probe_ready[b] <= !bank_busy[b] && ($urandom_range(99, 0) < probe_ready_percent);
      probe_done[b]  <= bank_busy[b] && (bank_done_at[b] <= cycle);
    end
  end

  // Sources: the MSHRs may withdraw a READ, the drain holds its WRITE
  always @(negedge clk) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      write_valid <= 1'b0;
      write_count = 0;
    end else begin
      if (!read_valid || read_taken || $urandom_range(9, 0) == 0) begin
        csl_l2_req_t r;
        r = '0;
        r.op = L2_READ;
        r.line = line_t'({$urandom, $urandom});
        r.alias_bits = ALIAS_W'($urandom);
        r.mshr_id = mshr_id_t'($urandom);
        read <= r;
        read_valid <= $urandom_range(99, 0) < source_percent;
      end
      if (!write_valid || write_taken) begin
        csl_l2_req_t w;
        if (write_taken) begin
          write_count++;
        end
        w = '0;
        w.op = L2_WRITE;
        w.line = line_t'({$urandom, $urandom});
        w.data = {16{$urandom}};
        w.data[0] = write_count;
        w.mask = {$urandom, $urandom};
        write <= w;
        write_valid <= $urandom_range(99, 0) < source_percent;
      end
    end
  end

  task automatic phase(string name, int cycles, int req_ready, int rsp, int fill_rdy, int probe_rdy,
                       int source);
    $display("test %s: %0d cycles", name, cycles);
    req_ready_percent = req_ready;
    rsp_percent = rsp;
    fill_ready_percent = fill_rdy;
    probe_ready_percent = probe_rdy;
    source_percent = source;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("l2 port testbench, seed %0d", seed);
    cycle = 0;
    link_ready = 1'b1;
    link_delay = 10;
    l2_rsp_valid = 1'b0;
    l2_rsp = '0;
    for (int i = 0; i < 4; i++) begin
      probe_lines[i] = line_t'(i * 7 + 1);
    end
    req_ready_percent = 100;
    source_percent = 0;
    #1 rst_n = 1'b0;
    reset_dut(4);

    $display("test link: up after reset");
    repeat (4 * LinkBound) @(negedge clk);
    if (!link_up) begin
      fail("link did not come up");
    end
    phase("steady", 3000, 80, 40, 70, 60, 60);
    phase("stalled L2", 2000, 10, 20, 30, 30, 90);
    phase("busy responses", 2000, 90, 90, 50, 20, 50);

    $display("test reset: in mid-traffic, L2 slow to drop link-ready");
    link_delay = 12;
    reset_dut(3);
    phase("after reset", 3000, 70, 50, 60, 60, 70);

    // Let the last probes finish before the totals
    rsp_percent = 0;
    probe_ready_percent = 100;
    repeat (3 * ProbeBound) @(negedge clk);
    if (probes_owed.size() != 0) begin
      fail("probes left without an ack");
    end
    $display("reads %0d, writes %0d, fills %0d, acks %0d, probes %0d", count_reads, count_writes,
             count_fills, count_acks, count_probes);
    if (count_reads == 0 || count_writes == 0 || count_fills == 0 || count_acks == 0 ||
        count_probes == 0) begin
      fail("a kind of transfer was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
