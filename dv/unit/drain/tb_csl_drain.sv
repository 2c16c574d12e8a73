// Store drain testbench

`timescale 1ns / 1ps

module tb_csl_drain;
  import csl_pkg::*;

  localparam csl_cfg_t Cfg = CslCfgA;
  localparam int Depth = 8;
  localparam int PressureEntries = 6;
  localparam int Timeout = 64;
  localparam int Slots = COMMIT_STORES;
  localparam int MaxStall = 400;

  typedef struct {
    line_t line;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_BYTES-1:0][7:0] data;
    bit barrier_after;
    bit held;
    bit waiting;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [Slots-1:0] store_valid;
  csl_store_commit_t [Slots-1:0] store;
  logic store_ready;
  logic [Slots-1:0] store_first;
  logic [Slots-1:0] store_second;
  sq_id_t visible_sq_id;
  logic tso;
  logic switch_arm;
  logic switch_track;
  sq_id_t switch_point;
  logic switch_barrier;
  logic switch_acked;
  logic query_valid;
  line_t query_line;
  logic query_hit;
  logic write_valid;
  logic write_ready;
  csl_l2_req_t write;
  logic write_ack;
  logic acked;

  csl_drain #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .store_valid_i   (store_valid),
      .store_i         (store),
      .store_ready_o   (store_ready),
      .stb2_head_i     (visible_sq_id),
      .tso_i           (tso),
      .barrier_i       (1'b0),
      .switch_arm_i    (switch_arm),
      .switch_track_i  (switch_track),
      .switch_point_i  (switch_point),
      .switch_barrier_i(switch_barrier),
      .switch_acked_o  (switch_acked),
      .query_valid_i   (query_valid),
      .query_line_i    (query_line),
      .query_hit_o     (query_hit),
      .write_valid_o   (write_valid),
      .write_ready_i   (write_ready),
      .write_o         (write),
      .write_ack_i     (write_ack),
      .acked_o         (acked)
  );

  always #5 clk = ~clk;

  // Reference state
  entry_t model[$];
  int outstanding;
  longint cycle;
  longint last_store_cycle;
  bit held_last;
  bit store_taken;
  int awake;
  int stall_cycles;
  longint ack_due[$];
  logic [LINE_BYTES-1:0][7:0] l2_data[line_t];
  logic [LINE_BYTES-1:0][7:0] golden_data[line_t];
  line_t sent_lines[$];
  logic [LINE_BYTES-1:0] sent_masks[$];
  int writes_seen;
  int stores_seen;
  int merges_seen;
  int query_writes_seen;
  int timeout_writes_seen;
  bit out_held[$];
  sq_id_t next_sq_id;
  int switches_seen;
  int switch_waits_seen;
  int switch_state;
  int switch_timer;
  int splits_seen;
  int split_waits_seen;
  csl_store_commit_t second_due;
  bit second_owed;

  // Stimulus controls
  int ready_percent;
  int ack_delay_max;
  bit ack_enable;
  int switch_percent;

  function automatic line_t line_of(csl_store_commit_t s);
    return s.pa[PA_W-1:LINE_OFFSET_W];
  endfunction

  function automatic void fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    $fatal(1, "drain testbench mismatch");
  endfunction

  // Apply one store to a line image
  function automatic void apply_bytes(ref logic [LINE_BYTES-1:0][7:0] data,
                                      ref logic [LINE_BYTES-1:0] mask, input csl_store_commit_t s);
    int granule = int'(s.pa[LINE_OFFSET_W-1:3]);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (s.mask[b]) begin
        data[granule*GRANULE_BYTES+b] = s.data[b];
        mask[granule*GRANULE_BYTES+b] = 1'b1;
      end
    end
  endfunction

  // Store in program order into the golden image
  function automatic void golden_store(csl_store_commit_t s);
    line_t line = line_of(s);
    logic [LINE_BYTES-1:0][7:0] data;
    logic [LINE_BYTES-1:0] mask;
    data = golden_data.exists(line) ? golden_data[line] : '0;
    mask = '0;
    apply_bytes(data, mask, s);
    golden_data[line] = data;
  endfunction

  // Merge or allocate by the ordering rules
  function automatic int model_store(csl_store_commit_t s, bit sending, bit no_merge, bit first,
                                     bit second);
    line_t line = line_of(s);
    int target = -1;
    int first_open = sending ? 1 : 0;
    int first_entry = -1;
    bit line_end = s.pa[LINE_OFFSET_W-1:3] == 3'd7;
    bit line_start = s.pa[LINE_OFFSET_W-1:3] == 3'd0;

    // Count a second part in the next line, which joins nothing
    if (second && line_start) begin
      splits_seen++;
    end

    // Join the first part when the second lies in the same line
    if (second && !line_start) begin
      foreach (model[i]) begin
        if (model[i].waiting) begin
          first_entry = i;
        end
      end
      if (first_entry < 0) begin
        fail("second part of a split store without the entry of its first part");
      end
      model[first_entry].waiting = 1'b0;
      splits_seen++;
    end

    if (second && !line_start && model[first_entry].line == line) begin
      target = first_entry;
    end else if (no_merge) begin
      target = -1;
    end else if (tso) begin
      int last = model.size() - 1;
      if (last >= first_open && model[last].line == line && !model[last].barrier_after) begin
        target = last;
      end
    end else begin
      for (int i = model.size() - 1; i >= first_open; i--) begin
        if (model[i].line == line) begin
          target = i;
          break;
        end
      end
      for (int i = (target < 0) ? model.size() : target; i < model.size(); i++) begin
        if (model[i].barrier_after) begin
          target = -1;
        end
      end
    end
    if (target < 0) begin
      entry_t e;
      e.line = line;
      e.mask = '0;
      e.data = '0;
      e.barrier_after = 1'b0;
      e.held = 1'b0;
      e.waiting = 1'b0;
      model.push_back(e);
      target = model.size() - 1;
    end else begin
      merges_seen++;
    end
    apply_bytes(model[target].data, model[target].mask, s);
    if (first && !line_end) begin
      model[target].waiting = 1'b1;
    end
    if (s.barrier) begin
      model[model.size()-1].barrier_after = 1'b1;
    end
    if (model.size() > Depth) begin
      fail("store accepted beyond the drain depth");
    end
    return target;
  endfunction

  function automatic bit model_held();
    foreach (model[i]) begin
      if (model[i].held) begin
        return 1'b1;
      end
    end
    foreach (out_held[i]) begin
      if (out_held[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_barrier();
    foreach (model[i]) begin
      if (model[i].barrier_after) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_holds(line_t line);
    foreach (model[i]) begin
      if (model[i].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Compare the WRITE with the oldest entry
  function automatic void check_write();
    if (model.size() == 0) begin
      fail("WRITE with an empty drain");
    end
    if (write.op != L2_WRITE) begin
      fail("WRITE with the wrong op");
    end
    if (write.line != model[0].line) begin
      fail($sformatf("WRITE line %h, expected oldest entry line %h", write.line, model[0].line));
    end
    if (write.mask != model[0].mask) begin
      fail($sformatf("WRITE mask %h, expected %h", write.mask, model[0].mask));
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (model[0].mask[b] && (write.data[b] != model[0].data[b])) begin
        fail($sformatf("WRITE data byte %0d is %h, expected %h", b, write.data[b], model[0].data[b]
             ));
      end
    end
  endfunction

  // Check every cycle and advance the reference
  always @(posedge clk) begin
    bit trigger;
    bit hit_expected;
    bit fire;
    bit timed_out;
    bit head_closed;
    cycle++;

    if (!rst_n) begin
      if (store_ready) begin
        fail("store_ready_o high in reset");
      end
      model.delete();
      outstanding = 0;
      out_held.delete();
      ack_due.delete();
      held_last = 1'b0;
      last_store_cycle = cycle;
      golden_data = l2_data;
      awake = 0;
    end else begin
      awake++;
      hit_expected = query_valid && model_holds(query_line);
      if (query_hit !== hit_expected) begin
        fail($sformatf("query_hit_o %b, expected %b", query_hit, hit_expected));
      end
      if (switch_acked !== (!model_held() && !switch_arm)) begin
        fail($sformatf("switch_acked_o %b, expected %b", switch_acked, !model_held() && !switch_arm
             ));
      end
      if (acked !== ((model.size() == 0) && (outstanding == 0))) begin
        fail($sformatf(
             "acked_o %b with %0d entries and %0d writes unacknowledged",
             acked,
             model.size(),
             outstanding
             ));
      end
      if ((model.size() + Slots <= Depth) && !store_ready && awake > 1) begin
        fail("store_ready_o low with room for both slots");
      end

      // Write triggers
      timed_out = (cycle - last_store_cycle) > Timeout;
      trigger   = (model.size() >= PressureEntries) || model_barrier() || hit_expected || timed_out;
      trigger   = trigger && (model.size() != 0);
      if (model.size() != 0 && model[0].waiting) begin
        if (write_valid) begin
          fail("WRITE of an entry whose store still has a part to come");
        end
        if (trigger) begin
          split_waits_seen++;
        end
        trigger = 1'b0;
      end

      // The head takes no store once its WRITE is due, also while no WRITE can be offered
      head_closed = trigger || held_last;
      if (outstanding >= 255) begin
        if (write_valid && !held_last) begin
          fail("WRITE offered with 255 WRITEs unacknowledged");
        end
        trigger = 1'b0;
      end
      if (trigger && !write_valid) begin
        fail($sformatf(
             "no WRITE although due (entries %0d barrier %0b query %0b timeout %0b)",
             model.size(),
             model_barrier(),
             hit_expected,
             timed_out
             ));
      end
      if (write_valid && !trigger && !held_last) begin
        fail($sformatf("WRITE without a reason (entries %0d)", model.size()));
      end
      if (write_valid) begin
        check_write();
        if (hit_expected) begin
          query_writes_seen++;
        end else if (timed_out && model.size() < PressureEntries && !model_barrier()) begin
          timeout_writes_seen++;
        end
      end
      fire = write_valid && write_ready;
      held_last = write_valid && !write_ready;

      // A switch barrier follows every entry held before this cycle
      if (switch_barrier) begin
        if (model.size() != 0) begin
          model[model.size()-1].barrier_after = 1'b1;
        end
        switches_seen++;
        if (model_held()) begin
          switch_waits_seen++;
        end
      end

      // Arming holds every entry and WRITE the drain has
      if (switch_arm) begin
        foreach (model[i]) begin
          model[i].held = 1'b1;
        end
        foreach (out_held[i]) begin
          out_held[i] = 1'b1;
        end
      end

      // Stores, slot 0 first
      store_taken = store_ready && (|store_valid);
      if (store_taken) begin
        for (int s = 0; s < Slots; s++) begin
          if (store_valid[s]) begin
            int target;
            target = model_store(
              store[s],
              head_closed,
              switch_barrier && (s == 0 || !store_valid[0]),
              store_first[s],
              store_second[s]
            );
            if (switch_arm || (switch_track && sq_older(store[s].sq_id, switch_point))) begin
              model[target].held = 1'b1;
            end
            golden_store(store[s]);
            stores_seen++;

            // Keep the STB2 head on a store until its last part has left
            visible_sq_id <= store_first[s] ? store[s].sq_id : sq_inc(
                store[s].sq_id, Cfg.stb2_entries
            );
          end
        end
        last_store_cycle = cycle;
      end

      // Retire the oldest entry into the L2
      if (fire) begin
        logic [LINE_BYTES-1:0][7:0] data;
        data = l2_data.exists(write.line) ? l2_data[write.line] : '0;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (write.mask[b]) begin
            data[b] = write.data[b];
          end
        end
        l2_data[write.line] = data;
        sent_lines.push_back(write.line);
        sent_masks.push_back(write.mask);
        out_held.push_back(model[0].held);
        void'(model.pop_front());
        outstanding++;
        writes_seen++;
        ack_due.push_back(cycle + 1 + longint'($urandom_range(ack_delay_max, 0)));
      end

      if (write_ack) begin
        if (outstanding == 0) begin
          fail("acknowledgement without a WRITE");
        end
        outstanding--;
        void'(ack_due.pop_front());
        void'(out_held.pop_front());
      end

      if (store_ready || !(|store_valid)) begin
        stall_cycles = 0;
      end else if (++stall_cycles > MaxStall) begin
        fail("stores refused for too long");
      end
    end
  end

  // L2 side: ready and in-order acknowledgements
  always @(negedge clk) begin
    write_ready <= rst_n && ($urandom_range(99, 0) < ready_percent);
    write_ack   <= rst_n && ack_enable && (ack_due.size() != 0) && (ack_due[0] <= cycle);
  end

  // Stimulus helpers
  function automatic csl_store_commit_t make_store(line_t line, int granule, logic [7:0] mask,
                                                   logic [63:0] data, bit barrier);
    csl_store_commit_t s;
    s = '0;
    s.sq_id = next_sq_id;
    next_sq_id = sq_inc(next_sq_id, Cfg.stb2_entries);
    s.pa = {line, 3'(granule), 3'b000};
    s.alias_bits = ALIAS_W'($urandom);
    s.mask = mask;
    s.data = data;
    s.barrier = barrier;
    return s;
  endfunction

  task automatic idle_inputs();
    store_valid <= '0;
    store_first <= '0;
    store_second <= '0;
    query_valid <= 1'b0;
    switch_barrier <= 1'b0;
    switch_arm <= 1'b0;
    switch_track <= 1'b0;
  endtask

  // Arm at the next store, then place the switch barrier
  task automatic place_switch();
    @(negedge clk);
    switch_arm   <= 1'b1;
    switch_point <= next_sq_id;
    @(negedge clk);
    switch_arm <= 1'b0;
    switch_barrier <= 1'b1;
    @(negedge clk);
    switch_barrier <= 1'b0;
  endtask

  // Run the arm, track and barrier steps at random in the random phases
  always @(negedge clk) begin
    if (switch_state == 0 && switch_percent != 0 && $urandom_range(99, 0) < switch_percent) begin
      sq_id_t point;
      point = next_sq_id;
      repeat ($urandom_range(6, 0)) point = sq_inc(point, Cfg.stb2_entries);
      switch_arm   <= 1'b1;
      switch_point <= point;
      switch_state = 1;
    end else if (switch_state == 1) begin
      switch_arm   <= 1'b0;
      switch_track <= 1'b1;
      switch_state = 2;
      switch_timer = $urandom_range(20, 1);
    end else if (switch_state == 2) begin
      if (--switch_timer == 0) begin
        switch_track   <= 1'b0;
        switch_barrier <= 1'b1;
        switch_state = 3;
      end
    end else if (switch_state == 3) begin
      switch_barrier <= 1'b0;
      switch_state = 0;
    end
  end

  // Offer up to two stores until accepted
  task automatic push(csl_store_commit_t s0, bit v0, csl_store_commit_t s1, bit v1,
                      logic [Slots-1:0] first = '0, logic [Slots-1:0] second = '0);
    @(negedge clk);
    store[0] <= s0;
    store[1] <= s1;
    store_valid <= {v1, v0};
    store_first <= first;
    store_second <= second;
    @(posedge clk);
    while (!store_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    store_valid  <= '0;
    store_first  <= '0;
    store_second <= '0;
  endtask

  task automatic push_one(csl_store_commit_t s);
    push(s, 1'b1, '0, 1'b0);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Let every entry leave and every WRITE be acknowledged
  task automatic drain_all(int limit);
    int waited = 0;
    ready_percent = 100;
    ack_enable = 1'b1;
    while (!(model.size() == 0 && outstanding == 0)) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail("drain did not empty");
      end
    end
  endtask

  task automatic expect_sent(line_t lines[$], string what);
    if (sent_lines.size() != lines.size()) begin
      foreach (sent_lines[i]) begin
        $display("  WRITE %0d to line %h", i, sent_lines[i]);
      end
      fail($sformatf("%s: %0d WRITEs, expected %0d", what, sent_lines.size(), lines.size()));
    end
    foreach (lines[i]) begin
      if (sent_lines[i] != lines[i]) begin
        fail($sformatf("%s: WRITE %0d to line %h, expected %h", what, i, sent_lines[i], lines[i]));
      end
    end
  endtask

  task automatic expect_byte(line_t line, int index, logic [7:0] value, string what);
    if (!l2_data.exists(line) || l2_data[line][index] != value) begin
      fail($sformatf("%s: L2 byte %0d of line %h is not %h", what, index, line, value));
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void check_memory(string what);
    foreach (golden_data[line]) begin
      if (!l2_data.exists(line)) begin
        fail($sformatf("%s: line %h never written", what, line));
      end
    end
    foreach (l2_data[line]) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (golden_data.exists(line) && l2_data[line][b] != golden_data[line][b]) begin
          fail($sformatf(
               "%s: line %h byte %0d is %h, program order gives %h",
               what,
               line,
               b,
               l2_data[line][b],
               golden_data[line][b]
               ));
        end
      end
    end
  endfunction

  // Directed: three stores around a barrier, L2 held back
  task automatic test_barrier_rvwmo();
    line_t flag_line = 50'h100;
    line_t data_line = 50'h204;
    line_t x_line = 50'h308;
    line_t expected[$];
    $display("test barrier_rvwmo: flag, data, fence, flag");
    tso <= 1'b0;
    ready_percent = 0;
    sent_lines.delete();
    push_one(make_store(flag_line, 0, 8'h01, 64'h00, 1'b0));
    push_one(make_store(data_line, 0, 8'h01, 64'h01, 1'b1));
    push_one(make_store(flag_line, 0, 8'h01, 64'h01, 1'b0));
    drain_all(500);
    expected = '{flag_line, data_line, flag_line};
    expect_sent(expected, "flag not merged across the fence");

    $display("test barrier_rvwmo: x=1, fence, x=2, x=3");
    ready_percent = 0;
    sent_lines.delete();
    push_one(make_store(x_line, 1, 8'h01, 64'h01, 1'b1));
    push_one(make_store(x_line, 1, 8'h01, 64'h02, 1'b0));
    push_one(make_store(x_line, 1, 8'h01, 64'h03, 1'b0));
    drain_all(500);
    expected = '{x_line, x_line};
    expect_sent(expected, "x=3 merges into the youngest entry");
    expect_byte(x_line, 8, 8'h03, "x ends at 3");

    $display("test barrier_rvwmo: barrier on slot 0, same line in slot 1");
    ready_percent = 0;
    sent_lines.delete();
    push(make_store(x_line, 2, 8'h0f, 64'h11111111, 1'b1), 1'b1, make_store(
         x_line, 2, 8'h03, 64'h2222, 1'b0), 1'b1);
    drain_all(500);
    expected = '{x_line, x_line};
    expect_sent(expected, "slot 1 does not merge across the barrier of slot 0");
    expect_byte(x_line, 16, 8'h22, "slot 1 byte wins");
    expect_byte(x_line, 18, 8'h11, "slot 0 byte kept");
  endtask

  // Directed: TSO merges only into the youngest entry
  task automatic test_tso();
    line_t a = 50'h40;
    line_t b = 50'h81;
    line_t expected[$];
    $display("test tso: A, B, A, A");
    tso <= 1'b1;
    ready_percent = 0;
    sent_lines.delete();
    push_one(make_store(a, 0, 8'hff, 64'h0101010101010101, 1'b0));
    push_one(make_store(b, 0, 8'hff, 64'h0202020202020202, 1'b0));
    push_one(make_store(a, 1, 8'hff, 64'h0303030303030303, 1'b0));
    push(make_store(a, 2, 8'hff, 64'h04, 1'b0), 1'b1, make_store(a, 2, 8'h01, 64'h05, 1'b0), 1'b1);
    drain_all(500);
    expected = '{a, b, a};
    expect_sent(expected, "TSO order");
    expect_byte(a, 16, 8'h05, "younger slot wins");

    $display("test rvwmo: A, B, A merges");
    tso <= 1'b0;
    ready_percent = 0;
    sent_lines.delete();
    push_one(make_store(a, 0, 8'hff, 64'h0101010101010101, 1'b0));
    push_one(make_store(b, 0, 8'hff, 64'h0202020202020202, 1'b0));
    push_one(make_store(a, 1, 8'hff, 64'h0303030303030303, 1'b0));
    drain_all(500);
    expected = '{a, b};
    expect_sent(expected, "RVWMO merge into the older entry of the line");
  endtask

  // Directed: a switch barrier stops merging and waits for the older acknowledgements
  task automatic test_switch();
    line_t a = 50'h3c0;
    line_t b = 50'h3c1;
    line_t expected[$];
    int waited;
    $display("test switch: A, B, switch, A in RVWMO");
    tso <= 1'b0;
    ready_percent = 0;
    ack_enable = 1'b0;
    sent_lines.delete();
    push_one(make_store(a, 0, 8'h01, 64'h01, 1'b0));
    push_one(make_store(b, 0, 8'h01, 64'h02, 1'b0));
    place_switch();
    push_one(make_store(a, 0, 8'h01, 64'h03, 1'b0));
    ready_percent = 100;
    wait_cycles(20);
    expected = '{a, b};
    expect_sent(expected, "the barrier writes the older entries at once");
    if (switch_acked) begin
      fail("switch_acked_o high before the older WRITEs are acknowledged");
    end
    ack_enable = 1'b1;
    waited = 0;
    while (!switch_acked) begin
      @(negedge clk);
      if (++waited > 40) begin
        fail("switch_acked_o missing after the acknowledgements");
      end
    end
    drain_all(200);
    expected = '{a, b, a};
    expect_sent(expected, "A after the switch does not merge into the older A");
    expect_byte(a, 0, 8'h03, "A ends with the younger store");

    $display("test switch: barrier and a store in one cycle, TSO");
    tso <= 1'b1;
    ready_percent = 0;
    sent_lines.delete();
    push_one(make_store(a, 1, 8'h01, 64'h04, 1'b0));
    @(negedge clk);
    store[0] <= make_store(a, 1, 8'h01, 64'h05, 1'b0);
    store_valid <= 2'b01;
    switch_barrier <= 1'b1;
    @(negedge clk);
    store_valid <= '0;
    switch_barrier <= 1'b0;
    drain_all(200);
    expected = '{a, a};
    expect_sent(expected, "no merge in the barrier cycle");
    expect_byte(a, 8, 8'h05, "younger byte wins");

    $display("test switch: empty drain");
    place_switch();
    @(negedge clk);
    if (!switch_acked) begin
      fail("switch_acked_o low with nothing held at the barrier");
    end
    tso <= 1'b0;
  endtask

  // Directed: the idle timeout writes a lone entry
  task automatic test_timeout();
    int waited = 0;
    $display("test timeout: one store, %0d idle cycles", Timeout);
    ready_percent = 100;
    sent_lines.delete();
    push_one(make_store(50'h77, 3, 8'h0f, 64'h1234, 1'b0));
    while (sent_lines.size() == 0) begin
      @(negedge clk);
      if (++waited > Timeout + 8) begin
        fail("timeout write missing");
      end
    end
    $display("  written %0d cycles after the store", waited);
    drain_all(100);
  endtask

  // Directed: a query writes oldest first until the line has left
  task automatic test_query();
    line_t a = 50'h500;
    line_t b = 50'h601;
    line_t c = 50'h702;
    line_t expected[$];
    $display("test query: A, C, B, query C");
    ready_percent = 100;
    sent_lines.delete();
    push_one(make_store(a, 0, 8'h01, 64'h1, 1'b0));
    push_one(make_store(c, 0, 8'h01, 64'h2, 1'b0));
    push_one(make_store(b, 0, 8'h01, 64'h3, 1'b0));
    @(negedge clk);
    query_line  <= c;
    query_valid <= 1'b1;
    @(posedge clk);
    while (query_hit) begin
      @(posedge clk);
    end
    @(negedge clk);
    query_valid <= 1'b0;
    expected = '{a, c};
    expect_sent(expected, "query writes A then C");
    wait_cycles(10);
    expected = '{a, c};
    expect_sent(expected, "B waits without a trigger");
    drain_all(200);
  endtask

  // Directed: fill the drain against a stalled L2, then count delayed acks
  task automatic test_backpressure();
    $display("test backpressure: stalled L2, full drain, late acks");
    ready_percent = 0;
    ack_enable = 1'b0;
    for (int i = 0; i < Depth - 2; i++) begin
      push_one(make_store(50'h900 + line_t'(i), i, 8'hff, {$urandom, $urandom}, 1'b0));
    end
    push(make_store(50'h910, 0, 8'hff, {$urandom, $urandom}, 1'b0), 1'b1, make_store(
         50'h911, 1, 8'hff, {$urandom, $urandom}, 1'b0), 1'b1);
    wait_cycles(5);
    if (store_ready) begin
      fail("store_ready_o high with a full drain");
    end
    if (!write_valid) begin
      fail("full drain not writing");
    end
    ready_percent = 50;
    wait_cycles(60);
    if (acked) begin
      fail("acked_o high with acknowledgements missing");
    end
    drain_all(400);
    if (!acked) begin
      fail("acked_o low after every acknowledgement");
    end
  endtask

  // Directed: the two parts of a store inside one line leave in one WRITE
  task automatic test_split();
    line_t a = 50'h4a0;
    line_t b = 50'h4c0;
    line_t x = 50'h4e0;
    line_t expected[$];
    csl_store_commit_t first;
    csl_store_commit_t second;

    $display("test split: RVWMO, parts apart by a timeout and a query of their line");
    tso <= 1'b0;
    ready_percent = 100;
    ack_enable = 1'b1;
    sent_lines.delete();
    sent_masks.delete();
    first = make_store(a, 2, 8'hf0, 64'h44332211_00000000, 1'b0);
    second = first;
    second.pa = {a, 3'd3, 3'b000};
    second.mask = 8'h0f;
    second.data = 64'h88776655;
    push(first, 1'b1, '0, 1'b0, 2'b01, 2'b00);
    @(negedge clk);
    query_line  <= a;
    query_valid <= 1'b1;
    wait_cycles(Timeout + 10);
    query_valid <= 1'b0;
    if (sent_lines.size() != 0) begin
      fail("first part of a split store written alone");
    end
    push(second, 1'b1, '0, 1'b0, 2'b00, 2'b01);
    drain_all(200);
    expected = '{a};
    expect_sent(expected, "one WRITE for a split store inside one line");
    if (sent_masks[0] != 64'h0000_0000_0ff0_0000) begin
      fail($sformatf("split store WRITE mask %h", sent_masks[0]));
    end

    $display("test split: TSO, first part fills the drain, L2 stalled");
    tso <= 1'b1;
    ready_percent = 0;
    sent_lines.delete();
    sent_masks.delete();
    expected = '{};
    for (int i = 0; i < Depth - 2; i++) begin
      push_one(make_store(b + line_t'(i), 0, 8'hff, {$urandom, $urandom}, 1'b0));
      expected.push_back(b + line_t'(i));
    end
    first = make_store(a, 5, 8'he0, 64'hccbbaa00_00000000, 1'b0);
    second = first;
    second.pa = {a, 3'd6, 3'b000};
    second.mask = 8'h1f;
    second.data = 64'h11_ffeeddcc;
    push(first, 1'b1, '0, 1'b0, 2'b01, 2'b00);
    fork
      push(second, 1'b1, '0, 1'b0, 2'b00, 2'b01);
      begin
        wait_cycles(8);
        if (store_ready) begin
          fail("store_ready_o high with seven entries");
        end
        ready_percent = 100;
      end
    join
    drain_all(300);
    expected.push_back(a);
    expect_sent(expected, "TSO order with the split store whole");
    if (sent_masks[Depth-2] != 64'h001f_e000_0000_0000) begin
      fail($sformatf("split store WRITE mask %h", sent_masks[Depth-2]));
    end
    expect_byte(a, 45, 8'haa, "first part byte");
    expect_byte(a, 52, 8'h11, "second part byte");

    $display("test split: line crossing, parts together and apart");
    sent_lines.delete();
    sent_masks.delete();
    first = make_store(x, 7, 8'hc0, 64'h2211_0000_0000_0000, 1'b0);
    second = first;
    second.pa = {x + line_t'(1), 3'd0, 3'b000};
    second.mask = 8'h03;
    second.data = 64'h4433;
    push(first, 1'b1, second, 1'b1);
    first = make_store(x + line_t'(2), 7, 8'h80, 64'h55 << 56, 1'b0);
    second = first;
    second.pa = {x + line_t'(3), 3'd0, 3'b000};
    second.mask = 8'h7f;
    second.data = 64'h66;
    push(first, 1'b1, '0, 1'b0, 2'b01, 2'b00);
    wait_cycles(5);
    push(second, 1'b1, '0, 1'b0, 2'b00, 2'b01);
    drain_all(300);
    expected = '{x, x + line_t'(1), x + line_t'(2), x + line_t'(3)};
    expect_sent(expected, "one WRITE for each line of a line-crossing store");
    tso <= 1'b0;
  endtask

  // Directed: a split store joins an entry ahead of an older store, then TSO applies
  task automatic test_join_switch();
    line_t a = 50'h5a0;
    line_t b = 50'h5c0;
    line_t expected[$];
    csl_store_commit_t older;
    csl_store_commit_t first;
    csl_store_commit_t second;
    csl_store_commit_t younger;

    $display("test join_switch: A, then B and a split store to A under RVWMO, then TSO");
    tso <= 1'b0;
    ready_percent = 0;
    ack_enable = 1'b1;
    sent_lines.delete();
    sent_masks.delete();
    push_one(make_store(a, 0, 8'h01, 64'h01, 1'b0));

    // Merge the first part into the entry of A, older than the entry of B
    older = make_store(b, 0, 8'h01, 64'h02, 1'b0);
    first = make_store(a, 2, 8'hf0, 64'h06050403_00000000, 1'b0);
    second = first;
    second.pa = {a, 3'd3, 3'b000};
    second.mask = 8'h01;
    second.data = 64'h07;
    push(older, 1'b1, first, 1'b1, 2'b10, 2'b00);

    // Switch to TSO and send the second part with a younger store to A beside it
    tso <= 1'b1;
    younger = make_store(a, 4, 8'h01, 64'h08, 1'b0);
    push(second, 1'b1, younger, 1'b1, 2'b00, 2'b01);
    drain_all(300);
    expected = '{a, b, a};
    expect_sent(expected, "the TSO store is written after the older store of B");
    if (sent_masks[0] != 64'h0000_0000_01f0_0001) begin
      fail($sformatf("joined entry WRITE mask %h", sent_masks[0]));
    end
    expect_byte(a, 24, 8'h07, "second part byte");
    expect_byte(a, 32, 8'h08, "younger store byte");
    tso <= 1'b0;
  endtask

  // Build a store that crosses from a line into the next one, first and second part
  function automatic void make_crossing(line_t line, output csl_store_commit_t first,
                                        output csl_store_commit_t second);
    first = make_store(line, 7, 8'hc0, {$urandom, $urandom}, 1'b0);
    second = first;
    second.pa = {line + line_t'(1), 3'd0, 3'b000};
    second.mask = 8'h03;
    second.data = {$urandom, $urandom};
  endfunction

  // Directed: a run of line-crossing split stores whose first parts reach the head entry
  task automatic test_crossing_run();
    line_t x = 50'h7a0;
    line_t w = 50'h7f0;
    line_t expected[$];
    csl_store_commit_t first;
    csl_store_commit_t second;
    csl_store_commit_t next_first;
    csl_store_commit_t next_second;

    for (int mode = 0; mode < 2; mode++) begin
      string name;
      name = (mode == 1) ? "TSO" : "RVWMO";
      $display("test crossing_run: %s, five entries, then crossing stores from line X", name);
      tso <= 1'(mode);
      ready_percent = 100;
      ack_enable = 1'b1;
      sent_lines.delete();
      sent_masks.delete();

      // Fill five entries below the pressure level, X at the head
      push_one(make_store(x, 0, 8'hff, {$urandom, $urandom}, 1'b0));
      for (int i = 1; i < PressureEntries - 1; i++) begin
        push_one(make_store(x + line_t'(16 * i), 0, 8'hff, {$urandom, $urandom}, 1'b0));
      end

      // Send an older store of a new line beside the first part, then pairs of parts
      make_crossing(x, first, second);
      push(make_store(w, 1, 8'hff, {$urandom, $urandom}, 1'b0), 1'b1, first, 1'b1, 2'b10, 2'b00);
      for (int i = 0; i < 6; i++) begin
        make_crossing(x, next_first, next_second);
        push(second, 1'b1, next_first, 1'b1, 2'b10, 2'b01);
        second = next_second;
      end
      push(second, 1'b1, '0, 1'b0, 2'b00, 2'b01);
      drain_all(400);

      // Expect X, the older lines and W, then the parts. Under RVWMO they merge into one entry
      // of each line, and under TSO every part but the first opens an entry.
      expected = '{x};
      for (int i = 1; i < PressureEntries - 1; i++) begin
        expected.push_back(x + line_t'(16 * i));
      end
      expected.push_back(w);
      if (mode == 0) begin
        expected.push_back(x + line_t'(1));
        expected.push_back(x);
      end else begin
        expected.push_back(x);
        for (int i = 0; i < 6; i++) begin
          expected.push_back(x + line_t'(1));
          expected.push_back(x);
        end
        expected.push_back(x + line_t'(1));
      end
      expect_sent(expected, {name, " crossing run"});
    end
    tso <= 1'b0;
  endtask

  // Directed: a first part meets a head that is due while 255 WRITEs are unacknowledged
  task automatic test_outstanding_full();
    line_t base = 50'h3000;
    line_t head_line;
    int line_count = 0;
    int waited = 0;
    csl_store_commit_t first;
    csl_store_commit_t second;

    $display("test outstanding_full: 255 WRITEs unacknowledged, split store into the head line");
    tso <= 1'b0;
    ready_percent = 100;
    ack_enable = 1'b0;
    sent_lines.delete();
    sent_masks.delete();

    // Send single stores until 255 WRITEs wait and the pressure level is reached
    while (outstanding < 255 || model.size() < PressureEntries) begin
      push_one(make_store(base + line_t'(line_count), 0, 8'hff, {$urandom, $urandom}, 1'b0));
      line_count++;
      if (line_count > 400) begin
        fail("255 unacknowledged WRITEs never reached");
      end
    end
    wait_cycles(2);
    if (write_valid || model.size() != PressureEntries || outstanding != 255) begin
      fail($sformatf(
           "setup: %0d entries, %0d WRITEs unacknowledged, write_valid_o %b",
           model.size(),
           outstanding,
           write_valid
           ));
    end

    // Send an older store of a new line beside a split store of the head line
    head_line = model[0].line;
    first = make_store(head_line, 2, 8'hf0, 64'h44332211_00000000, 1'b0);
    second = first;
    second.pa = {head_line, 3'd3, 3'b000};
    second.mask = 8'h0f;
    second.data = 64'h88776655;
    push(make_store(base + line_t'(line_count), 0, 8'hff, {$urandom, $urandom}, 1'b0), 1'b1, first,
         1'b1, 2'b10, 2'b00);
    wait_cycles(2);
    if (store_ready) begin
      fail("store_ready_o high with eight entries");
    end

    // Return the acknowledgements and send the second part
    ack_enable = 1'b1;
    push(second, 1'b1, '0, 1'b0, 2'b00, 2'b01);
    while (!(model.size() == 0 && outstanding == 0)) begin
      @(negedge clk);
      if (++waited > 600) begin
        fail("drain did not empty after the acknowledgements");
      end
    end
    if (sent_lines[sent_lines.size()-1] != head_line ||
        sent_masks[sent_masks.size()-1] != 64'h0000_0000_0ff0_0000) begin
      fail("split store not written whole in the last WRITE");
    end
    $display("  %0d WRITEs, the split store last", sent_lines.size());
  endtask

  // Random traffic on a small set of lines, with split stores whose second part comes later
  task automatic random_phase(string name, int cycles, int store_percent, int barrier_percent,
                              int tso_mode, int ready_pct, int lines);
    $display("test random %s: %0d cycles", name, cycles);
    ready_percent = ready_pct;
    ack_enable = 1'b1;
    ack_delay_max = 12;
    for (int n = 0; n < cycles || second_owed; n++) begin
      @(negedge clk);
      if (store_valid != '0 && !store_taken) begin
        continue;
      end
      store_first  <= '0;
      store_second <= '0;

      // Offer the owed second part, or nothing, since STB2 sends it next
      if (second_owed) begin
        if ($urandom_range(99, 0) < 40) begin
          store[0] <= second_due;
          store[1] <= make_store(
              50'h1000 + line_t'($urandom_range(
                  lines - 1, 0
              )),
              $urandom_range(
                  7, 0
              ),
              8'($urandom),
              {
                $urandom, $urandom
              },
              1'b0
          );
          store_valid <= ($urandom_range(1, 0) == 1) ? 2'b11 : 2'b01;
          store_second <= 2'b01;
          second_owed = 1'b0;
        end else begin
          store_valid <= '0;
        end
        query_valid <= $urandom_range(99, 0) < 20;
        continue;
      end

      for (int s = 0; s < Slots; s++) begin
        store[s] <= make_store(
            50'h1000 + line_t'($urandom_range(
                lines - 1, 0
            )),
            $urandom_range(
                7, 0
            ),
            8'($urandom),
            {
              $urandom, $urandom
            },
            $urandom_range(
                99, 0) < barrier_percent
        );
      end
      if ($urandom_range(99, 0) < store_percent) begin
        logic [Slots-1:0] valid;
        valid = ($urandom_range(1, 0) == 1) ? 2'b11 : 2'b01;
        store_valid <= valid;

        // Make the youngest store the first part of a split store
        if (n < cycles && $urandom_range(99, 0) < 15) begin
          csl_store_commit_t part;
          int slot = valid[1] ? 1 : 0;
          int offset = $urandom_range(7, 1);
          int granule = $urandom_range(7, 0);
          line_t line = 50'h1000 + line_t'($urandom_range(lines - 1, 0));
          part = make_store(line, granule, 8'hff << offset, {$urandom, $urandom}, 1'b0);
          second_due = part;
          second_due.pa = {(granule == 7) ? line + line_t'(1) : line, 3'(granule + 1), 3'b000};
          second_due.mask = 8'hff >> (8 - $urandom_range(offset, 1));
          second_due.data = {$urandom, $urandom};
          store[slot] <= part;
          store_first[slot] <= 1'b1;
          second_owed = 1'b1;
        end
      end else begin
        store_valid <= '0;
      end
      if (tso_mode == 2 && $urandom_range(99, 0) < 2) begin
        tso <= !tso;
      end else if (tso_mode != 2) begin
        tso <= tso_mode[0];
      end
      query_valid <= $urandom_range(99, 0) < 20;
      query_line  <= 50'h1000 + line_t'($urandom_range(lines, 0));
    end

    // Let an offered second part be taken, since STB2 never withdraws it
    @(negedge clk);
    while (store_second != '0 && !store_taken) begin
      @(negedge clk);
    end
    idle_inputs();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("drain testbench, seed %0d", seed);
    cycle = 0;
    ready_percent = 100;
    ack_enable = 1'b1;
    ack_delay_max = 6;
    tso = 1'b0;
    switch_percent = 0;
    switch_state = 0;
    next_sq_id = '0;
    switch_point = '0;
    store = '0;
    query_line = '0;
    visible_sq_id = '0;
    second_owed = 1'b0;
    splits_seen = 0;
    split_waits_seen = 0;
    idle_inputs();
    #1 rst_n = 1'b0;
    reset_dut(4);
    wait_cycles(2);

    test_barrier_rvwmo();
    test_tso();
    test_switch();
    test_timeout();
    test_query();
    test_backpressure();
    test_split();
    test_join_switch();
    test_crossing_run();
    test_outstanding_full();
    check_memory("directed");

    switch_percent = 2;
    random_phase("rvwmo", 4000, 60, 5, 0, 70, 6);
    random_phase("tso", 4000, 60, 5, 1, 70, 6);
    random_phase("switching", 4000, 70, 3, 2, 40, 10);
    random_phase("sparse", 3000, 3, 1, 2, 90, 16);
    switch_percent = 0;
    drain_all(2000);
    check_memory("random");

    $display("test reset: in mid-traffic, store in the first cycle after");
    random_phase("before reset", 300, 80, 3, 2, 30, 6);
    reset_dut(3);
    store[0] <= make_store(50'h2000, 0, 8'hff, 64'h55, 1'b0);
    store_valid <= 2'b01;
    @(posedge clk);
    while (!store_ready) begin
      @(posedge clk);
    end
    @(negedge clk);
    store_valid <= '0;
    random_phase("after reset", 2000, 60, 5, 2, 60, 6);
    drain_all(2000);
    check_memory("reset");

    $display("stores %0d, merges %0d, writes %0d, query writes %0d, timeout writes %0d",
             stores_seen, merges_seen, writes_seen, query_writes_seen, timeout_writes_seen);
    $display("switch barriers %0d, %0d of them waiting for acknowledgements", switches_seen,
             switch_waits_seen);
    $display("split stores %0d, %0d cycles with a WRITE due held for a second part", splits_seen,
             split_waits_seen);
    if (merges_seen == 0 || query_writes_seen == 0 || timeout_writes_seen == 0 ||
        switch_waits_seen == 0 || splits_seen == 0 || split_waits_seen == 0) begin
      fail("a write reason or merges were never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
