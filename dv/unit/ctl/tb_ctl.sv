// Register block testbench

module tb_ctl;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int Counters = 8;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  csl_reg_req_t req;
  logic rsp_valid;
  csl_reg_rsp_t rsp;
  logic tso;
  logic ssbd;
  logic flush_valid;
  sq_id_t flush_sq_id;
  sq_id_t stb2_head;
  sq_id_t stb2_tail;
  logic drain_arm;
  logic drain_track;
  sq_id_t drain_point;
  logic drain_barrier;
  logic drain_switch_acked;
  logic link_up;
  logic stb2_empty;
  logic drain_acked;
  logic write_error;
  logic [SLICES-1:0] ev_load;
  logic [SLICES-1:0] ev_store;
  logic [SLICES-1:0] ev_check_wait;
  logic ev_order_violation;
  logic ev_redispatch;
  logic [SLICES-1:0] ev_reroute;
  logic [SLICES-1:0] ev_replay;
  logic [SLICES-1:0] ev_miss;
  csl_bank_map_e bank_map;
  logic fence_active;
  logic fence_freeze;
  logic fence_clear;
  logic fence_quiet;
  logic fence_idle;

  csl_ctl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .reg_req_valid_i     (req_valid),
      .reg_req_ready_o     (req_ready),
      .reg_req_i           (req),
      .reg_rsp_valid_o     (rsp_valid),
      .reg_rsp_o           (rsp),
      .tso_o               (tso),
      .ssbd_o              (ssbd),
      .flush_valid_i       (flush_valid),
      .flush_sq_id_i       (flush_sq_id),
      .stb2_head_i         (stb2_head),
      .stb2_tail_i         (stb2_tail),
      .drain_arm_o         (drain_arm),
      .drain_track_o       (drain_track),
      .drain_point_o       (drain_point),
      .drain_barrier_o     (drain_barrier),
      .drain_switch_acked_i(drain_switch_acked),
      .bank_map_o          (bank_map),
      .fence_active_o      (fence_active),
      .fence_freeze_o      (fence_freeze),
      .fence_clear_o       (fence_clear),
      .fence_quiet_i       (fence_quiet),
      .fence_idle_i        (fence_idle),
      .link_up_i           (link_up),
      .stb2_empty_i        (stb2_empty),
      .drain_acked_i       (drain_acked),
      .write_error_i       (write_error),
      .ev_load_i           (ev_load),
      .ev_store_i          (ev_store),
      .ev_check_wait_i     (ev_check_wait),
      .ev_order_violation_i(ev_order_violation),
      .ev_redispatch_i     (ev_redispatch),
      .ev_reroute_i        (ev_reroute),
      .ev_replay_i         (ev_replay),
      .ev_miss_i           (ev_miss)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference counts. A read sees the events up to two cycles before it is
  // accepted, so keep the totals of the previous cycle too.
  longint unsigned count[Counters];
  longint unsigned count_seen[Counters];
  bit events_on;
  int checks;

  task automatic fail(string message);
    $display("[%0t] MISMATCH: %s", $time, message);
    $fatal(1, "%s", message);
  endtask

  function automatic int ones(logic [SLICES-1:0] bits);
    return $countones(bits);
  endfunction

  // Drive random events and count them as the registers must
  always @(negedge clk) begin
    if (events_on && rst_n) begin
      ev_load = SLICES'($urandom());
      ev_store = SLICES'($urandom());
      ev_check_wait = SLICES'($urandom());
      ev_order_violation = 1'($urandom());
      ev_redispatch = 1'($urandom());
      ev_reroute = SLICES'($urandom());
      ev_replay = SLICES'($urandom());
      ev_miss = SLICES'($urandom());
    end else begin
      ev_load = '0;
      ev_store = '0;
      ev_check_wait = '0;
      ev_order_violation = 1'b0;
      ev_redispatch = 1'b0;
      ev_reroute = '0;
      ev_replay = '0;
      ev_miss = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_seen = count;
      count[0] += longint'(ones(ev_load));
      count[1] += longint'(ones(ev_store));
      count[2] += longint'(ones(ev_check_wait));
      count[3] += longint'(ev_order_violation);
      count[4] += longint'(ev_redispatch);
      count[5] += longint'(ones(ev_reroute));
      count[6] += longint'(ones(ev_replay));
      count[7] += longint'(ones(ev_miss));
    end
  end

  // Store environment. Every store has a unique number in dispatch order
  // and a position that gives its SQ id. A flush reuses positions.
  localparam int Depth = Cfg.stb2_entries;
  localparam int SwitchTarget = 32;

  typedef struct {
    int value;
    longint accepted;
    int boundary;
    int scan;
    longint last_ack;
    longint drained;
  } mode_write_t;

  bit traffic_on;
  int next_seq;
  int next_position;
  int position_of[int];
  int flush_position;
  int stb2_seqs[$];
  longint drain_due[$];
  int drain_seqs[$];
  bit drain_held[$];
  int barriers;
  longint cycle;
  longint ack_cycle[int];
  bit flushed_seq[int];
  mode_write_t writes[$];
  int in_force;
  int latency_max;
  int latencies;
  int strong_checks;

  function automatic sq_id_t id_of(int seq);
    return {1'((seq / Depth) % 2), SQ_IDX_W'(seq % Depth)};
  endfunction

  // Drive the STB2 view and the drain acknowledgement before each edge
  always @(negedge clk) begin
    stb2_tail <= id_of(next_position);
    stb2_head <= id_of((stb2_seqs.size() != 0) ? position_of[stb2_seqs[0]] : next_position);
    drain_switch_acked <= !(1'b1 inside {drain_held});
    flush_valid <= 1'b0;
    if (traffic_on && rst_n && stb2_seqs.size() > 2 && $urandom_range(99, 0) < 3) begin
      flush_position = position_of[stb2_seqs[stb2_seqs.size()-$urandom_range(2, 1)]];
      flush_valid <= 1'b1;
      flush_sq_id <= id_of(flush_position);
    end
  end

  // Advance the stores at each edge, older effects first
  always @(posedge clk) begin
    bit ack;
    cycle++;
    if (!rst_n) begin
      stb2_seqs.delete();
      drain_due.delete();
      drain_seqs.delete();
      drain_held.delete();
    end else begin
      ack = (drain_due.size() != 0) && (drain_due[0] <= cycle);

      // Hold the stores the drain has when armed, as the drain does
      if (drain_arm) begin
        foreach (drain_held[i]) begin
          drain_held[i] = 1'b1;
        end
      end
      barriers += int'(drain_barrier);

      if (ack) begin
        ack_cycle[drain_seqs[0]] = cycle;
        void'(drain_due.pop_front());
        void'(drain_seqs.pop_front());
        void'(drain_held.pop_front());
      end

      // Flush removes the youngest stores
      if (flush_valid) begin
        while (stb2_seqs.size() != 0 && position_of[stb2_seqs[stb2_seqs.size()-1]] >= flush_position)
        begin
          flushed_seq[stb2_seqs.pop_back()] = 1'b1;
        end
        next_position = flush_position;
      end

      if (traffic_on) begin
        // Stores leave STB2 in order into the drain
        repeat ($urandom_range(
            2, 0
        )) begin
          if (stb2_seqs.size() != 0 && drain_seqs.size() < 16 && $urandom_range(99, 0) < 40) begin
            longint due;
            due = cycle + longint'($urandom_range(24, 1));
            if (drain_due.size() != 0 && due <= drain_due[drain_due.size()-1]) begin
              due = drain_due[drain_due.size()-1] + 1;
            end
            drain_held.push_back(drain_arm || (drain_track && sq_entry_older(
                                 id_of(position_of[stb2_seqs[0]]), drain_point)));
            drain_seqs.push_back(stb2_seqs.pop_front());
            drain_due.push_back(due);
          end
        end

        // Dispatch new stores up to a full STB2, never in a flush cycle
        if (!flush_valid && stb2_seqs.size() <= Depth - 2) begin
          repeat ($urandom_range(
              2, 0
          )) begin
            stb2_seqs.push_back(next_seq);
            position_of[next_seq] = next_position;
            next_seq++;
            next_position++;
          end
        end
      end

      // Record a MODE write after the stores dispatched in its cycle
      if (req_valid && req_ready && req.write && req.addr == 12'h018) begin
        mode_write_t entry;
        entry.value = int'(req.wdata[1:0]);
        entry.accepted = cycle;
        entry.boundary = next_seq;
        entry.drained = -1;
        entry.scan = 0;
        entry.last_ack = cycle;
        writes.push_back(entry);
      end
    end
  end


  // While the older stores of a write are out, both values must apply
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < writes.size(); k++) begin
        int previous;
        int required;
        // The older stores are done once each is acknowledged or flushed
        while (writes[k].drained < 0) begin
          if (writes[k].scan == writes[k].boundary) begin
            writes[k].drained = writes[k].last_ack;
          end else if (flushed_seq.exists(writes[k].scan)) begin
            writes[k].scan++;
          end else if (ack_cycle.exists(writes[k].scan)) begin
            if (ack_cycle[writes[k].scan] > writes[k].last_ack) begin
              writes[k].last_ack = ack_cycle[writes[k].scan];
            end
            writes[k].scan++;
          end else begin
            break;
          end
        end
        if (cycle <= writes[k].accepted) begin
          continue;
        end
        if (writes[k].drained >= 0 && cycle > writes[k].drained) begin
          continue;
        end
        previous = (k == 0) ? in_force : writes[k-1].value;
        required = writes[k].value | previous;
        strong_checks++;
        if ((required & 1) && !tso)
          fail($sformatf("TSO not applied during the switch to %0d", writes[k].value));
        if ((required & 2) && !ssbd)
          fail($sformatf("SSBD not applied during the switch to %0d", writes[k].value));
      end
    end
  end

  // Bank fence environment. The slices, MSHRs and replays report quiet a set
  // number of cycles after issue closes, and the banks report idle a set number
  // of cycles after the freeze. Outside those steps both inputs toggle at random.
  typedef enum int {
    REF_IDLE,
    REF_QUIESCE,
    REF_FREEZE,
    REF_CLEAR
  } ref_fence_e;

  ref_fence_e ref_fence;
  csl_bank_map_e ref_map;
  csl_bank_map_e ref_request;
  int quiet_delay;
  int idle_delay;
  int step_cycles;
  longint fence_start;
  int fence_longest;
  int fences;
  bit banks_error_expected;
  int fence_checks;

  always @(negedge clk) begin
    if (ref_fence == REF_QUIESCE) begin
      fence_quiet <= step_cycles >= quiet_delay;
      fence_idle  <= 1'($urandom());
    end else if (ref_fence == REF_FREEZE) begin
      fence_quiet <= 1'b1;
      fence_idle  <= step_cycles >= idle_delay;
    end else begin
      fence_quiet <= 1'($urandom());
      fence_idle  <= 1'($urandom());
    end
  end

  // Compare the sequence with the reference at each edge, then step the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_fence   = REF_IDLE;
      ref_map     = MAP_FULL;
      ref_request = MAP_FULL;
      step_cycles = 0;
    end else begin
      if (fence_active != (ref_fence != REF_IDLE)) begin
        fail($sformatf("fence active %0d in reference step %s", fence_active, ref_fence.name()));
      end
      if (fence_freeze != (ref_fence inside {REF_FREEZE, REF_CLEAR})) begin
        fail($sformatf("fence freeze %0d in reference step %s", fence_freeze, ref_fence.name()));
      end
      if (fence_clear != (ref_fence == REF_CLEAR)) begin
        fail($sformatf("fence clear %0d in reference step %s", fence_clear, ref_fence.name()));
      end
      if (bank_map != ref_map) fail($sformatf("bank map %0d, expected %0d", bank_map, ref_map));
      fence_checks++;

      // A BANKS write is refused while a fence runs
      if (req_valid && req_ready && req.write && req.addr == 12'h01C) begin
        banks_error_expected = ref_fence != REF_IDLE;
      end

      step_cycles++;
      unique case (ref_fence)
        REF_QUIESCE: begin
          if (fence_quiet) begin
            ref_fence   = REF_FREEZE;
            step_cycles = 0;
          end
        end
        REF_FREEZE: begin
          if (fence_idle) begin
            ref_fence = REF_CLEAR;
          end
        end
        REF_CLEAR: begin
          ref_fence = REF_IDLE;
          ref_map   = ref_request;
          fences++;
          if (int'(cycle - fence_start) > fence_longest) fence_longest = int'(cycle - fence_start);
        end
        default: begin
          if (req_valid && req_ready && req.write && req.addr == 12'h01C) begin
            if (csl_bank_map_e'(req.wdata[0]) != ref_request) begin
              ref_fence   = REF_QUIESCE;
              ref_request = csl_bank_map_e'(req.wdata[0]);
              fence_start = cycle;
              step_cycles = 0;
            end
          end
        end
      endcase
    end
  end

  function automatic logic [3:0] active_of(csl_bank_map_e map);
    return (map == MAP_FULL) ? 4'hF : 4'h3;
  endfunction

  // Write BANKS and check the answer and the register afterwards
  task automatic banks_write(input logic value);
    logic [REG_DATA_W-1:0] rdata;
    logic error;
    access (12'h01C, 1'b1, {31'h0, value}, rdata, error);
    if (error != banks_error_expected) begin
      fail($sformatf(
           "BANKS write of %0d answered error %0d, expected %0d", value, error, banks_error_expected
           ));
    end
    expect_read(12'h01C, {31'h0, ref_request});
  endtask

  // Run fences with set delays, writing BANKS, and switching the mode if asked, while each one runs
  task automatic fence_sequence(int count, int quiet_limit, bit mode_writes);
    for (int round = 0; round < count; round++) begin
      logic [REG_DATA_W-1:0] rdata;
      logic error;
      quiet_delay = $urandom_range(quiet_limit, 0);
      idle_delay  = $urandom_range(4, 0);
      if ($urandom_range(3, 0) == 0) begin
        banks_write(ref_request);
        if (ref_fence != REF_IDLE) fail("a write of the requested map started a fence");
      end
      banks_write(!ref_request);
      if (mode_writes) switch_sequence(1, 0);
      while (ref_fence != REF_IDLE) begin
        access (12'h00C, 1'b0, '0, rdata, error);
        if (error) fail("STATUS read answered an error");
        if (ref_fence != REF_IDLE && rdata[6] != 1'b1) fail("STATUS.FENCING clear during a fence");
        if ($urandom_range(2, 0) == 0) banks_write(1'($urandom()));
      end
      @(negedge clk);
      expect_read(12'h00C, {20'h0, active_of(ref_map), 8'h00}, 32'h0000_0F40);
    end
  endtask

  // One bus access, checking the handshake and the response timing
  task automatic access (input logic [REG_ADDR_W-1:0] addr, input logic write,
                         input logic [REG_DATA_W-1:0] wdata, output logic [REG_DATA_W-1:0] rdata,
                         output logic error);
    @(negedge clk);
    req_valid = 1'b1;
    req.addr  = addr;
    req.write = write;
    req.wdata = wdata;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
    if (!rsp_valid) fail($sformatf("no response one cycle after the request to %03h", addr));
    if (req_ready) fail("ready while a response is pending");
    rdata = rsp.rdata;
    error = rsp.error;
    @(negedge clk);
    if (rsp_valid) fail("response held for more than one cycle");
    checks++;
  endtask

  task automatic expect_read(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] value,
                             input logic [REG_DATA_W-1:0] mask = '1);
    logic [REG_DATA_W-1:0] rdata;
    logic error;
    access (addr, 1'b0, '0, rdata, error);
    if (error || ((rdata & mask) != (value & mask))) begin
      fail($sformatf("read %03h gave %08h error %0d, expected %08h", addr, rdata, error, value));
    end
  endtask

  task automatic expect_error(input logic [REG_ADDR_W-1:0] addr, input logic write);
    logic [REG_DATA_W-1:0] rdata;
    logic error;
    access (addr, write, 32'hFFFF_FFFF, rdata, error);
    if (!error) fail($sformatf("access to %03h (write %0d) did not answer an error", addr, write));
  endtask

  task automatic expect_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data);
    logic [REG_DATA_W-1:0] rdata;
    logic error;
    access (addr, 1'b1, data, rdata, error);
    if (error) fail($sformatf("write to %03h answered an error", addr));
  endtask

  // Read a counter while events run, checking both halves
  task automatic check_counter(int index);
    logic [REG_DATA_W-1:0] low;
    logic [REG_DATA_W-1:0] high;
    logic error;
    longint unsigned expected;
    @(negedge clk);
    req_valid = 1'b1;
    req.addr  = REG_ADDR_W'(12'h100 + 8 * index);
    req.write = 1'b0;
    req.wdata = '0;
    while (!req_ready) @(negedge clk);
    expected = count_seen[index];
    @(negedge clk);
    req_valid = 1'b0;
    if (!rsp_valid || rsp.error) fail("counter read failed");
    low = rsp.rdata;
    access (REG_ADDR_W'(12'h104 + 8 * index), 1'b0, '0, high, error);
    if (error || {high, low} != expected) begin
      fail($sformatf("counter %0d read %08h_%08h, expected %016h", index, high, low, expected));
    end
  endtask

  // Write MODE, then poll STATUS until the value is in force. With
  // overlap set the next write may come while the switch is pending.
  task automatic switch_sequence(int count, bit overlap);
    logic [REG_DATA_W-1:0] rdata;
    logic error;
    longint read_cycle;
    longint done;
    int value;
    for (int n = 0; n < count; n++) begin
      value = $urandom_range(3, 0);
      expect_write(12'h018, 32'(value));
      if (overlap && n != count - 1 && $urandom_range(1, 0) == 1) begin
        continue;
      end
      forever begin
        @(negedge clk);
        req_valid = 1'b1;
        req.addr  = 12'h00C;
        req.write = 1'b0;
        while (!req_ready) @(negedge clk);
        read_cycle = cycle + 1;
        @(negedge clk);
        req_valid = 1'b0;
        rdata = rsp.rdata;
        done = writes[writes.size()-1].drained;
        if (!rdata[5]) begin
          if (int'(rdata[1:0]) != value)
            fail($sformatf("STATUS shows %0d after the switch to %0d", rdata[1:0], value));
          if (done < 0 || done >= read_cycle)
            fail("switch ended before the older stores were acknowledged");
          if ({ssbd, tso} != 2'(value)) fail("mode outputs differ from STATUS after the switch");
          if (read_cycle - done > longint'(latency_max)) latency_max = int'(read_cycle - done);
          latencies++;
          in_force = value;
          writes.delete();
          break;
        end
        if (read_cycle - writes[writes.size()-1].accepted > 20000) begin
          fail($sformatf("switch to %0d never completed (older stores done at %0d)", value, done));
        end
        if (done >= 0 && read_cycle - done > SwitchTarget) begin
          fail($sformatf(
               "switch still pending %0d cycles after the last older acknowledgement",
               read_cycle - done
               ));
        end
      end
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (req_ready || rsp_valid) fail("bus active during reset");
    end
    #2;
    rst_n = 1'b1;
    for (int index = 0; index < Counters; index++) begin
      count[index] = 0;
      count_seen[index] = 0;
    end
    writes.delete();
    in_force = int'(Cfg.reset_tso);
  endtask

  initial begin
    int unsigned seed;
    logic [REG_DATA_W-1:0] config_value;
    logic [REG_DATA_W-1:0] rdata;
    logic error;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    link_up = 1'b0;
    stb2_empty = 1'b1;
    drain_acked = 1'b1;
    write_error = 1'b0;
    events_on = 1'b0;
    checks = 0;
    traffic_on = 1'b0;
    next_seq = 0;
    cycle = 0;
    fences = 0;
    fence_longest = 0;
    fence_checks = 0;
    quiet_delay = 0;
    idle_delay = 0;
    flush_sq_id = '0;
    apply_reset();

    // Access in the first cycle after reset
    expect_read(12'h000, 32'h4353_4C55);
    $display("ctl: identification");
    expect_read(12'h004, 32'h0000_0100);
    config_value = {8'd8, 8'd8, 8'd16, 4'd4, 3'b000, 1'b0};
    expect_read(12'h008, config_value);

    // Status follows its inputs
    $display("ctl: status");
    for (int trial = 0; trial < 16; trial++) begin
      link_up = trial[0];
      stb2_empty = trial[1];
      drain_acked = trial[2];
      expect_read(12'h00C, {20'h0, 4'hF, 3'b000, trial[2], trial[1], trial[0], 1'b0, Cfg.reset_tso
                  });
    end
    if (tso != Cfg.reset_tso) fail("ordering mode differs from its reset value");

    // Unmapped addresses and writes to read-only registers
    $display("ctl: errors");
    expect_error(12'h020, 1'b0);
    expect_error(12'h0FC, 1'b0);
    expect_error(12'h140, 1'b0);
    expect_error(12'h101, 1'b0);
    expect_error(12'h002, 1'b0);
    expect_error(12'hFFC, 1'b1);
    expect_error(12'h000, 1'b1);
    expect_error(12'h004, 1'b1);
    expect_error(12'h008, 1'b1);
    expect_error(12'h00C, 1'b1);
    expect_error(12'h100, 1'b1);
    expect_error(12'h13C, 1'b1);
    expect_read(12'h000, 32'h4353_4C55);
    expect_read(12'h014, 32'h0);

    // Sticky write error, cleared by a written one
    $display("ctl: write error");
    expect_read(12'h010, 32'h0);
    @(negedge clk);
    write_error = 1'b1;
    @(negedge clk);
    write_error = 1'b0;
    expect_read(12'h010, 32'h1);
    expect_write(12'h010, 32'h0);
    expect_read(12'h010, 32'h1);
    expect_write(12'h010, 32'h1);
    expect_read(12'h010, 32'h0);

    // A new error in the clearing cycle stays set
    @(negedge clk);
    req_valid = 1'b1;
    req.addr = 12'h010;
    req.write = 1'b1;
    req.wdata = 32'h1;
    write_error = 1'b1;
    @(negedge clk);
    req_valid   = 1'b0;
    write_error = 1'b0;
    @(negedge clk);
    expect_read(12'h010, 32'h1);

    // Counters under random events
    $display("ctl: counters");
    events_on = 1'b1;
    for (int round = 0; round < 40; round++) check_counter($urandom_range(Counters - 1, 0));

    // Carry into the high half and read the captured value
    events_on = 1'b0;
    repeat (2) @(negedge clk);
    u_dut.counter_q[2] = 64'h0000_0006_FFFF_FFF0;
    count[2] = 64'h0000_0006_FFFF_FFF0;
    count_seen[2] = 64'h0000_0006_FFFF_FFF0;
    events_on = 1'b1;
    repeat (20) @(negedge clk);
    check_counter(2);
    check_counter(2);

    // Clear every counter
    events_on = 1'b0;
    repeat (2) @(negedge clk);
    expect_write(12'h014, 32'h1);
    for (int index = 0; index < Counters; index++) begin
      count[index] = 0;
      count_seen[index] = 0;
    end
    for (int index = 0; index < Counters; index++) check_counter(index);
    events_on = 1'b1;
    for (int round = 0; round < 10; round++) check_counter($urandom_range(Counters - 1, 0));

    // Mode switches
    $display("ctl: mode switches, directed");
    events_on = 1'b0;
    in_force  = int'(Cfg.reset_tso);
    expect_read(12'h018, 32'(Cfg.reset_tso));
    switch_sequence(4, 0);
    expect_read(12'h018, 32'(in_force));
    $display("ctl: mode switches under store traffic");
    traffic_on = 1'b1;
    switch_sequence(60, 0);
    $display("ctl: back-to-back mode writes");
    switch_sequence(30, 1);
    traffic_on = 1'b0;
    $display(
        "ctl: %0d switches, longest %0d cycles from the last older acknowledgement, target %0d",
        latencies, latency_max, SwitchTarget);
    $display("ctl: %0d cycles checked for both rules", strong_checks);
    if (latencies < 40 || strong_checks == 0) fail("too few switches measured");

    // Bank fences
    $display("ctl: bank fences, directed");
    quiet_delay = 40;
    idle_delay  = 2;
    expect_read(12'h01C, 32'h0);
    expect_read(12'h00C, 32'h0000_0F00, 32'h0000_0F40);
    banks_write(1'b0);
    repeat (2) @(negedge clk);
    if (fence_active) fail("a write of the value in force started a fence");
    banks_write(1'b1);
    expect_read(12'h00C, 32'h0000_0F40, 32'h0000_0F40);
    banks_write(1'b0);
    while (ref_fence != REF_IDLE) @(negedge clk);
    @(negedge clk);
    expect_read(12'h00C, 32'h0000_0300, 32'h0000_0F40);
    expect_read(12'h01C, 32'h1);
    $display("ctl: bank fences with random delays and writes");
    fence_sequence(40, 300, 0);
    $display("ctl: bank fences beside mode writes under store traffic");
    traffic_on = 1'b1;
    fence_sequence(20, 60, 1);
    traffic_on = 1'b0;
    $display("ctl: %0d fences, longest %0d cycles from the write, %0d cycles compared", fences,
             fence_longest, fence_checks);
    if (fences < 60) fail("too few fences completed");

    // Reset in the middle of a fence
    $display("ctl: reset during a fence");
    quiet_delay = 1000;
    if (ref_request != MAP_FULL) banks_write(1'b0);
    while (ref_fence != REF_IDLE) @(negedge clk);
    banks_write(1'b1);
    repeat (5) @(negedge clk);
    apply_reset();
    expect_read(12'h01C, 32'h0);
    expect_read(12'h00C, 32'h0000_0F00, 32'h0000_0F40);
    if (fence_active || bank_map != MAP_FULL) fail("fence survived reset");

    // Reset in the middle of traffic
    $display("ctl: reset under traffic");
    fork
      apply_reset();
      begin
        @(negedge clk);
        req_valid = 1'b1;
        req.addr  = 12'h000;
        req.write = 1'b0;
      end
    join
    req_valid = 1'b0;
    events_on = 1'b0;
    access (12'h010, 1'b0, '0, rdata, error);
    if (error || rdata != 32'h0) fail("error bit survived reset");
    for (int index = 0; index < Counters; index++) check_counter(index);

    $display("ctl: %0d accesses checked", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
