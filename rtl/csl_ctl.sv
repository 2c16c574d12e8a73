// Control and status registers

module csl_ctl
  import csl_pkg::*;
#(
    parameter csl_cfg_t Cfg = CslCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  csl_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output csl_reg_rsp_t reg_rsp_o,

    // Modes and the switch sequence
    output logic   tso_o,
    output logic   ssbd_o,
    input  logic   flush_valid_i,
    input  sq_id_t flush_sq_id_i,
    input  sq_id_t stb2_head_i,
    input  sq_id_t stb2_tail_i,
    output logic   drain_arm_o,
    output logic   drain_track_o,
    output sq_id_t drain_point_o,
    output logic   drain_barrier_o,
    input  logic   drain_switch_acked_i,

    // Bank map and the fence sequence, with a copy of the map for each reader
    output csl_bank_map_e bank_map_o,
    output csl_bank_map_e bank_map_agu_o,
    output csl_bank_map_e bank_map_request_o,
    output csl_bank_map_e bank_map_stb2_o,
    output csl_bank_map_e bank_map_lq_o,
    output csl_bank_map_e bank_map_mshr_o,
    output csl_bank_map_e bank_map_l2_port_o,
    output csl_bank_map_e bank_map_amo_o,
    output csl_bank_map_e bank_map_pred_o,
    output logic          fence_active_o,
    output logic          fence_freeze_o,
    output logic          fence_clear_o,
    input  logic          fence_quiet_i,
    input  logic          fence_idle_i,

    // Status
    input logic link_up_i,
    input logic stb2_empty_i,
    input logic drain_acked_i,
    input logic write_error_i,

    // Events
    input logic [SLICES-1:0] ev_load_i,
    input logic [SLICES-1:0] ev_store_i,
    input logic [SLICES-1:0] ev_check_wait_i,
    input logic              ev_order_violation_i,
    input logic              ev_redispatch_i,
    input logic [SLICES-1:0] ev_reroute_i,
    input logic [SLICES-1:0] ev_replay_i,
    input logic [SLICES-1:0] ev_miss_i
);

  // Register map
  localparam logic [REG_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [REG_ADDR_W-1:0] AddrVersion = 12'h004;
  localparam logic [REG_ADDR_W-1:0] AddrConfig = 12'h008;
  localparam logic [REG_ADDR_W-1:0] AddrStatus = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] AddrError = 12'h010;
  localparam logic [REG_ADDR_W-1:0] AddrCounterCtrl = 12'h014;
  localparam logic [REG_ADDR_W-1:0] AddrMode = 12'h018;
  localparam logic [REG_ADDR_W-1:0] AddrBanks = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] AddrCounterBase = 12'h100;

  localparam logic [REG_DATA_W-1:0] IdValue = 32'h4353_4C55;
  localparam logic [REG_DATA_W-1:0] VersionValue = 32'h0000_0100;

  localparam int unsigned Counters = 8;
  localparam int unsigned CounterW = 64;
  localparam int unsigned CounterSelW = $clog2(Counters);
  localparam int unsigned IncrementW = $clog2(SLICES + 1);

  localparam int unsigned CounterLoad = 0;
  localparam int unsigned CounterStore = 1;
  localparam int unsigned CounterCheckWait = 2;
  localparam int unsigned CounterOrderViolation = 3;
  localparam int unsigned CounterRedispatch = 4;
  localparam int unsigned CounterReroute = 5;
  localparam int unsigned CounterReplay = 6;
  localparam int unsigned CounterMiss = 7;

  // Fixed register contents
  logic [REG_DATA_W-1:0] config_value;

  assign config_value = {
    8'(Cfg.drain_entries),
    8'(Cfg.wb_entries),
    8'(Cfg.mshr_entries),
    4'(Cfg.banks),
    3'b000,
    (Cfg.variant == VARIANT_B)
  };

  // Accept one request and answer it in the next cycle
  logic ready_q;
  logic accept;

  assign accept = reg_req_valid_i && ready_q;
  assign reg_req_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      reg_rsp_valid_o <= 1'b0;
    end else begin
      ready_q <= !accept;
      reg_rsp_valid_o <= accept;
    end
  end

  // Decode the address
  logic counter_hit;
  logic counter_high;
  logic [CounterSelW-1:0] counter_sel;
  logic aligned;

  assign aligned = (reg_req_i.addr[1:0] == 2'b00);
  assign counter_hit = aligned &&
      (reg_req_i.addr[REG_ADDR_W-1:CounterSelW+3] == AddrCounterBase[REG_ADDR_W-1:CounterSelW+3]);
  assign counter_high = reg_req_i.addr[2];
  assign counter_sel = reg_req_i.addr[CounterSelW+2:3];

  // Mode and error registers
  typedef enum logic [1:0] {
    SWITCH_IDLE,
    SWITCH_POINT,
    SWITCH_STORES,
    SWITCH_ACKS
  } switch_state_e;

  typedef struct packed {
    logic ssbd;
    logic tso;
  } mode_t;

  localparam mode_t ResetMode = '{ssbd: 1'b0, tso: Cfg.reset_tso};

  logic write_error_q;
  logic clear_counters;
  logic error_write;
  logic mode_write;
  mode_t written;
  mode_t force_q;
  mode_t force_d;
  mode_t request_q;
  mode_t strong_q;
  mode_t strong_d;
  mode_t apply_q;
  switch_state_e switch_q;
  switch_state_e switch_d;
  sq_id_t point_q;
  sq_id_t point_d;
  logic stores_out;

  assign error_write = accept && reg_req_i.write && (reg_req_i.addr == AddrError);
  assign clear_counters = accept && reg_req_i.write && (reg_req_i.addr == AddrCounterCtrl) &&
      reg_req_i.wdata[0];
  assign mode_write = accept && reg_req_i.write && (reg_req_i.addr == AddrMode);
  assign written = mode_t'(reg_req_i.wdata[1:0]);

  // Every store older than the point has left STB2 once the head is not older.
  // Compare the head as a live entry, because a point taken while STB2 is full
  // has the head's index and the other wrap bit.
  assign stores_out = !sq_entry_older(stb2_head_i, point_q);

  // Step the switch. A write in any state restarts it at the new point.
  always_comb begin
    switch_d = switch_q;
    force_d = force_q;
    strong_d = strong_q;
    point_d = point_q;
    drain_barrier_o = 1'b0;

    unique case (switch_q)
      SWITCH_POINT: begin
        point_d  = flush_valid_i ? flush_sq_id_i : stb2_tail_i;
        switch_d = SWITCH_STORES;
      end
      SWITCH_STORES: begin
        if (flush_valid_i && sq_entry_older(flush_sq_id_i, point_q)) begin
          point_d = flush_sq_id_i;
        end
        if (stores_out) begin
          drain_barrier_o = 1'b1;
          switch_d = SWITCH_ACKS;
        end
      end
      SWITCH_ACKS: begin
        if (drain_switch_acked_i) begin
          force_d  = request_q;
          switch_d = SWITCH_IDLE;
        end
      end
      default: ;
    endcase

    if (mode_write) begin
      strong_d = ((switch_q == SWITCH_IDLE) ? force_q : strong_q) | written;
      switch_d = SWITCH_POINT;
    end
  end

  // Let the drain hold the entries of the older stores
  assign drain_arm_o   = switch_q == SWITCH_POINT;
  assign drain_track_o = switch_q == SWITCH_STORES;
  assign drain_point_o = point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q  <= SWITCH_IDLE;
      force_q   <= ResetMode;
      request_q <= ResetMode;
      strong_q  <= ResetMode;
      apply_q   <= ResetMode;
      point_q   <= '0;
    end else begin
      switch_q <= switch_d;
      force_q  <= force_d;
      strong_q <= strong_d;
      point_q  <= point_d;
      apply_q  <= (switch_d == SWITCH_IDLE) ? force_d : strong_d;
      if (mode_write) begin
        request_q <= written;
      end
    end
  end

  // Clear on a written one and let a new error in the same cycle win
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_q <= 1'b0;
    end else if (write_error_i) begin
      write_error_q <= 1'b1;
    end else if (error_write && reg_req_i.wdata[0]) begin
      write_error_q <= 1'b0;
    end
  end

  assign tso_o  = apply_q.tso;
  assign ssbd_o = apply_q.ssbd;

  // Step the bank fence. The freeze waits for the bank stages to empty, so that
  // the clear cycle and the map switch find nothing in flight.
  typedef enum logic [1:0] {
    FENCE_IDLE,
    FENCE_QUIESCE,
    FENCE_FREEZE,
    FENCE_CLEAR
  } fence_state_e;

  fence_state_e fence_q;
  fence_state_e fence_d;
  csl_bank_map_e map_q;
  csl_bank_map_e banks_request_q;
  csl_bank_map_e banks_written;
  logic banks_write;
  logic fence_start;
  logic [SLICES-1:0] active_banks;

  assign banks_write = accept && reg_req_i.write && (reg_req_i.addr == AddrBanks);
  assign banks_written = csl_bank_map_e'(reg_req_i.wdata[0]);
  assign fence_start = banks_write && (fence_q == FENCE_IDLE) && (banks_written != banks_request_q);

  always_comb begin
    fence_d = fence_q;
    unique case (fence_q)
      FENCE_QUIESCE: begin
        if (fence_quiet_i) begin
          fence_d = FENCE_FREEZE;
        end
      end
      FENCE_FREEZE: begin
        if (fence_idle_i) begin
          fence_d = FENCE_CLEAR;
        end
      end
      FENCE_CLEAR: begin
        fence_d = FENCE_IDLE;
      end
      default: begin
        if (fence_start) begin
          fence_d = FENCE_QUIESCE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= FENCE_IDLE;
      map_q <= MAP_FULL;
      banks_request_q <= MAP_FULL;
    end else begin
      fence_q <= fence_d;
      if (fence_start) begin
        banks_request_q <= banks_written;
      end
      if (fence_q == FENCE_CLEAR) begin
        map_q <= banks_request_q;
      end
    end
  end

  assign bank_map_o = map_q;

  // Load the copies at the same edge as the map in force, from the same
  // registered request. A copy taken from the master a cycle later would let
  // the address unit plan reroute-queue room under the old map when issue
  // reopens. The attribute stops synthesis from merging the copies. Each bank
  // holds its own copy and loads it from the request in the clear cycle.
  localparam int unsigned MapCopies = 7;

  csl_bank_map_e [MapCopies-1:0] map_copy;

  for (genvar c = 0; c < MapCopies; c++) begin : g_map_copy
    (* keep *) csl_bank_map_e copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= MAP_FULL;
      end else if (fence_q == FENCE_CLEAR) begin
        copy_q <= banks_request_q;
      end
    end

    assign map_copy[c] = copy_q;
  end

  assign bank_map_request_o = banks_request_q;
  assign bank_map_agu_o     = map_copy[0];
  assign bank_map_stb2_o    = map_copy[1];
  assign bank_map_lq_o      = map_copy[2];
  assign bank_map_mshr_o    = map_copy[3];
  assign bank_map_l2_port_o = map_copy[4];
  assign bank_map_amo_o     = map_copy[5];
  assign bank_map_pred_o    = map_copy[6];
  assign fence_active_o     = fence_q != FENCE_IDLE;
  assign fence_freeze_o     = (fence_q == FENCE_FREEZE) || (fence_q == FENCE_CLEAR);
  assign fence_clear_o      = fence_q == FENCE_CLEAR;

  // Show the active banks of the map in force
  always_comb begin
    if (map_q == MAP_FULL) begin
      active_banks = SLICES'((1 << Cfg.banks) - 1);
    end else if (Cfg.variant == VARIANT_B) begin
      active_banks = SLICES'(4'b0101);
    end else begin
      active_banks = SLICES'(4'b0011);
    end
  end

  // Count the set event bits of each cycle, one cycle late
  logic [Counters-1:0][IncrementW-1:0] increment;
  logic [Counters-1:0][IncrementW-1:0] increment_q;
  logic [Counters-1:0][  CounterW-1:0] counter_q;
  logic [Counters-1:0][  CounterW-1:0] counter_next;
  logic [Counters-1:0][REG_DATA_W-1:0] captured_q;

  always_comb begin
    increment[CounterLoad] = IncrementW'($countones(ev_load_i));
    increment[CounterStore] = IncrementW'($countones(ev_store_i));
    increment[CounterCheckWait] = IncrementW'($countones(ev_check_wait_i));
    increment[CounterOrderViolation] = IncrementW'(ev_order_violation_i);
    increment[CounterRedispatch] = IncrementW'(ev_redispatch_i);
    increment[CounterReroute] = IncrementW'($countones(ev_reroute_i));
    increment[CounterReplay] = IncrementW'($countones(ev_replay_i));
    increment[CounterMiss] = IncrementW'($countones(ev_miss_i));
  end

  // Keep the carry out of the low half in a register and add it to the high
  // half in the next cycle. A 64-bit carry chain does not fit the cycle at the
  // slow corner. The high half of a count is its stored high half plus the
  // held carry, and that sum is what a read captures.
  localparam int unsigned HalfW = CounterW / 2;

  logic [Counters-1:0] carry_q;
  logic [Counters-1:0] carry_next;
  logic [Counters-1:0][HalfW-1:0] high_now;

  for (genvar index = 0; index < Counters; index++) begin : g_counter
    logic [HalfW:0] low_sum;

    assign low_sum = {1'b0, counter_q[index][HalfW-1:0]} + (HalfW + 1)'(increment_q[index]);
    assign high_now[index] = counter_q[index][CounterW-1:HalfW] + HalfW'(carry_q[index]);
    assign counter_next[index] = {high_now[index], low_sum[HalfW-1:0]};
    assign carry_next[index] = low_sum[HalfW];
  end

  // Clearing also drops the events of the clearing cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
      counter_q   <= '0;
      carry_q     <= '0;
      captured_q  <= '0;
    end else if (clear_counters) begin
      increment_q <= '0;
      counter_q   <= '0;
      carry_q     <= '0;
      captured_q  <= '0;
    end else begin
      increment_q <= increment;
      counter_q   <= counter_next;
      carry_q     <= carry_next;
      if (accept && !reg_req_i.write && counter_hit && !counter_high) begin
        captured_q[counter_sel] <= high_now[counter_sel];
      end
    end
  end

  // Read data and errors
  logic [REG_DATA_W-1:0] rdata;
  logic error;

  always_comb begin
    rdata = '0;
    error = 1'b0;
    if (counter_hit) begin
      rdata = counter_high ? captured_q[counter_sel] : counter_q[counter_sel][REG_DATA_W-1:0];
      error = reg_req_i.write;
    end else begin
      unique case (reg_req_i.addr)
        AddrId: begin
          rdata = IdValue;
          error = reg_req_i.write;
        end
        AddrVersion: begin
          rdata = VersionValue;
          error = reg_req_i.write;
        end
        AddrConfig: begin
          rdata = config_value;
          error = reg_req_i.write;
        end
        AddrStatus: begin
          rdata = {
            20'h0,
            active_banks,
            1'b0,
            fence_q != FENCE_IDLE,
            switch_q != SWITCH_IDLE,
            drain_acked_i,
            stb2_empty_i,
            link_up_i,
            force_q.ssbd,
            force_q.tso
          };
          error = reg_req_i.write;
        end
        AddrMode: begin
          rdata = {30'h0, request_q};
        end
        AddrBanks: begin
          rdata = {31'h0, banks_request_q};
          error = reg_req_i.write && (fence_q != FENCE_IDLE);
        end
        AddrError: begin
          rdata = {31'h0, write_error_q};
        end
        AddrCounterCtrl: begin
          rdata = '0;
        end
        default: begin
          error = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      reg_rsp_o.rdata <= reg_req_i.write ? '0 : rdata;
      reg_rsp_o.error <= error;
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Answer every accepted request in the next cycle and take no request meanwhile
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> reg_rsp_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_valid_o |-> !reg_req_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_valid_o |-> $past(accept));

  // Apply the mode in force when idle and never less than it or the request while switching
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (switch_q == SWITCH_IDLE) |-> (apply_q == force_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (switch_q != SWITCH_IDLE) |-> ((apply_q & force_q) == force_q) &&
      ((apply_q & request_q) == request_q));

  // Take the new mode only after the drain reports the older stores acknowledged
  assert property (@(posedge clk_i) disable iff (!rst_ni) (force_q != $past(
      force_q
  )) |-> $past(
      switch_q == SWITCH_ACKS
  ) && $past(
      drain_switch_acked_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_barrier_o |-> (switch_q == SWITCH_STORES));

  // Keep issue closed for the whole fence and switch the map only in the clear cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(fence_start) |-> fence_active_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (map_q != $past(
      map_q
  )) |-> $past(
      fence_q == FENCE_CLEAR
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_clear_o |-> $past(
      fence_q == FENCE_FREEZE
  ) && $past(
      fence_idle_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) banks_write && fence_active_o |=> $stable(
      banks_request_q
  ));

  // Every copy of the map equals the map in force outside a fence
  for (genvar c = 0; c < MapCopies; c++) begin : g_copy_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !fence_active_o |-> map_copy[c] == map_q)
    else $error("bank map copy %0d differs from the map in force", c);
  end

  // Finish every fence within its bound
  localparam int unsigned FenceBound = 3000;
  localparam int unsigned FenceCountW = $clog2(FenceBound + 1);
  logic [FenceCountW-1:0] fence_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_cycles_q <= '0;
    end else if (fence_q == FENCE_IDLE) begin
      fence_cycles_q <= '0;
    end else if (fence_cycles_q != '1) begin
      fence_cycles_q <= fence_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_cycles_q < FenceCountW'(FenceBound))
  else $error("bank fence longer than %0d cycles", FenceBound);

  // Fit the configuration into its fields
  initial begin
    assert (Cfg.banks <= SLICES && Cfg.banks < 16);
    assert (Cfg.mshr_entries < 256 && Cfg.wb_entries < 256 && Cfg.drain_entries < 256);
  end
`endif

endmodule
