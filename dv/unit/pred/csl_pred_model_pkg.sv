// Predictor reference model

package csl_pred_model_pkg;
  import csl_pkg::*;

  // Inputs of one cycle, as the unit sees them
  typedef struct {
    logic                        fire;
    csl_dispatch_t               dispatch;
    csl_dispatch_rsp_t           ids;
    csl_e3_t [SLICES-1:0]        e3;
    logic [SLICES-1:0]           check_valid;
    csl_check_rsp_t [SLICES-1:0] check;
    logic [SLICES-1:0]           order_valid;
    lq_id_t [SLICES-1:0]         order_lq_id;
    sq_id_t [SLICES-1:0]         order_sq_id;
    int unsigned                 commit_loads;
    int unsigned                 commit_stores;
    logic                        flush;
    sq_id_t                      flush_sq_id;
  } cycle_in_t;

  // What the unit knows of one dispatched µop
  typedef struct {
    bit          live;
    int unsigned id;
    mem_op_e     op;
    int unsigned key;
    int unsigned path;
    bit [2:0]    votes[2];
    bit          seen_e3;
    bit [1:0]    actual;
    bit          needed;
    bit          reported;
    int unsigned load_key;
  } uop_record_t;

  class pred_model;
    bit           variant_b;
    int unsigned  lq_depth;
    int unsigned  sq_depth;
    int unsigned  bank_size;
    int unsigned  nfs_size;
    int unsigned  ssit_size;
    int unsigned  lfst_size;
    int unsigned  key_width;
    int unsigned  path_width;
    int unsigned  bits;

    // Tables
    int unsigned  bank_counter[];
    int unsigned  nfs_counter [];
    bit           ssit_valid  [];
    int unsigned  ssit_set    [];
    bit           lfst_valid  [];
    int unsigned  lfst_store  [];
    int unsigned  path;

    // Records, by queue index
    uop_record_t  load_record [];
    uop_record_t  store_record[];
    int unsigned  load_head;
    int unsigned  store_head;

    // Records read at retire, trained one cycle later
    uop_record_t  trained_next[$             ];

    // Expected predict_o of the next cycle, and the stores each slot may name
    csl_predict_t expected;
    int unsigned  legal_wait  [DISPATCH_WIDTH] [$];

    function new(bit variant_b, int unsigned lq_depth, int unsigned sq_depth,
                 int unsigned bank_size, int unsigned nfs_size, int unsigned ssit_size);
      this.variant_b = variant_b;
      this.lq_depth = lq_depth;
      this.sq_depth = sq_depth;
      this.bank_size = bank_size;
      this.nfs_size = nfs_size;
      this.ssit_size = ssit_size;
      lfst_size = ssit_size / 8;
      path_width = $clog2(bank_size);
      key_width = path_width;
      if ($clog2(nfs_size) > key_width) key_width = $clog2(nfs_size);
      if ($clog2(ssit_size) > key_width) key_width = $clog2(ssit_size);
      bits = variant_b ? 1 : 2;
      bank_counter = new[bits * 3 * bank_size];
      nfs_counter = new[nfs_size];
      ssit_valid = new[ssit_size];
      ssit_set = new[ssit_size];
      lfst_valid = new[lfst_size];
      lfst_store = new[lfst_size];
      load_record = new[lq_depth];
      store_record = new[sq_depth];
      reset();
    endfunction

    static function uop_record_t blank(mem_op_e op);
      uop_record_t r;
      r.live = 0;
      r.id = 0;
      r.op = op;
      r.key = 0;
      r.path = 0;
      r.votes[0] = 0;
      r.votes[1] = 0;
      r.seen_e3 = 0;
      r.actual = 0;
      r.needed = 0;
      r.reported = 0;
      r.load_key = 0;
      return r;
    endfunction

    function void reset();
      uop_record_t empty;
      empty = blank(MEM_FENCE);
      foreach (bank_counter[e]) bank_counter[e] = 1;
      foreach (nfs_counter[e]) nfs_counter[e] = 0;
      foreach (ssit_valid[e]) ssit_valid[e] = 0;
      foreach (ssit_set[e]) ssit_set[e] = 0;
      foreach (lfst_valid[e]) lfst_valid[e] = 0;
      foreach (lfst_store[e]) lfst_store[e] = 0;
      foreach (load_record[i]) load_record[i] = empty;
      foreach (store_record[i]) store_record[i] = empty;
      path = 0;
      load_head = 0;
      store_head = 0;
      trained_next.delete();
      expected = '0;
      foreach (legal_wait[k]) legal_wait[k].delete();
    endfunction

    // Identifiers as {wrap, index}
    function int unsigned index_of(int unsigned id, int unsigned depth);
      return id % (1 << $clog2(depth));
    endfunction

    function int unsigned wrap_of(int unsigned id, int unsigned depth);
      return id >> $clog2(depth);
    endfunction

    function int unsigned advance(int unsigned id, int unsigned depth);
      if (index_of(id, depth) == depth - 1) return (wrap_of(id, depth) ^ 1) << $clog2(depth);
      return id + 1;
    endfunction

    // An entry with the point's index and the other wrap bit lies a whole queue before it
    function bit entry_before(int unsigned entry, int unsigned point, int unsigned depth);
      if (wrap_of(entry, depth) == wrap_of(point, depth))
        return index_of(entry, depth) < index_of(point, depth);
      return index_of(entry, depth) >= index_of(point, depth);
    endfunction

    // PC key and the bank table indices
    function int unsigned key_of(logic [63:0] pc);
      logic [63:0] low;
      logic [63:0] high;
      low  = (pc >> 1) & ((64'd1 << key_width) - 1);
      high = (pc >> (key_width + 1)) & ((64'd1 << key_width) - 1);
      return int'(low ^ high);
    endfunction

    function int unsigned table_index(int unsigned table_id, int unsigned key,
                                      int unsigned history);
      int unsigned k;
      int unsigned rotated;
      int unsigned mirrored;
      k = key % bank_size;
      case (table_id)
        0: return k;
        1: return k ^ history;
        default: begin
          rotated  = ((k << 1) | (k >> (path_width - 1))) % bank_size;
          mirrored = 0;
          for (int b = 0; b < path_width; b++) begin
            if ((history >> b) & 1) mirrored |= 1 << (path_width - 1 - b);
          end
          return rotated ^ mirrored;
        end
      endcase
    endfunction

    function int unsigned counter_slot(int unsigned bit_id, int unsigned table_id,
                                       int unsigned entry);
      return (bit_id * 3 + table_id) * bank_size + entry;
    endfunction

    function bit vote(int unsigned bit_id, int unsigned table_id, int unsigned key,
                      int unsigned history);
      return bank_counter[counter_slot(bit_id, table_id, table_index(table_id, key, history))] >= 2;
    endfunction

    static function bit majority(bit [2:0] votes);
      return (int'(votes[0]) + int'(votes[1]) + int'(votes[2])) >= 2;
    endfunction

    function bit [1:0] actual_bits(logic [63:0] va);
      return variant_b ? {1'b0, va[6]} : va[7:6];
    endfunction

    function bit is_bank_op(mem_op_e op);
      return op == MEM_LOAD || op == MEM_STORE;
    endfunction

    // The record of a queue index names exactly this identifier and is in flight
    function bit store_named(int unsigned id);
      uop_record_t r;
      r = store_record[index_of(id, sq_depth)];
      return r.live && r.id == id;
    endfunction

    // Train the tables from the records read in the previous cycle
    function void train(ref int unsigned bank_next[], ref int unsigned nfs_next[],
                        ref bit ssit_valid_next[], ref int unsigned ssit_set_next[]);
      int direction[int unsigned];
      int clears[int unsigned];

      // Bank counters, the last mover in retire order sets the direction
      foreach (trained_next[r]) begin
        if (!is_bank_op(trained_next[r].op) || !trained_next[r].seen_e3) continue;
        for (int j = 0; j < bits; j++) begin
          bit outcome;
          bit hit;
          outcome = trained_next[r].actual[j];
          hit = majority(trained_next[r].votes[j]) == outcome;
          for (int t = 0; t < 3; t++) begin
            if (hit && trained_next[r].votes[j][t] != outcome) continue;
            direction[counter_slot(j, t, table_index(t, trained_next[r].key, trained_next[r].path))]
                = outcome;
          end
        end
      end
      foreach (direction[slot]) begin
        if (direction[slot] == 1)
          bank_next[slot] = (bank_counter[slot] == 3) ? 3 : bank_counter[slot] + 1;
        else bank_next[slot] = (bank_counter[slot] == 0) ? 0 : bank_counter[slot] - 1;
      end

      // Non-forwarding counters, the younger store decides
      foreach (trained_next[r]) begin
        if (trained_next[r].op != MEM_STORE) continue;
        clears[trained_next[r].key%nfs_size] = trained_next[r].needed;
      end
      foreach (clears[e]) begin
        if (clears[e] == 1) nfs_next[e] = 0;
        else nfs_next[e] = (nfs_counter[e] == 7) ? 7 : nfs_counter[e] + 1;
      end

      // Store-set merges from the tables at the start of the cycle, younger last
      foreach (trained_next[r]) begin
        int unsigned store_entry;
        int unsigned load_entry;
        int unsigned set;
        if (trained_next[r].op != MEM_STORE || !trained_next[r].reported) continue;
        store_entry = trained_next[r].key % ssit_size;
        load_entry  = trained_next[r].load_key % ssit_size;
        if (ssit_valid[store_entry] && ssit_valid[load_entry])
          set = (ssit_set[store_entry] < ssit_set[load_entry]) ? ssit_set[store_entry] :
              ssit_set[load_entry];
        else if (ssit_valid[store_entry]) set = ssit_set[store_entry];
        else if (ssit_valid[load_entry]) set = ssit_set[load_entry];
        else set = trained_next[r].key % lfst_size;
        ssit_valid_next[store_entry] = 1;
        ssit_set_next[store_entry] = set;
        ssit_valid_next[load_entry] = 1;
        ssit_set_next[load_entry] = set;
      end
    endfunction

    // One clock edge with the inputs of the cycle before it
    function void step(cycle_in_t in);
      int unsigned slot_path[DISPATCH_WIDTH];
      int unsigned path_end;
      int unsigned bank_next[];
      int unsigned nfs_next[];
      bit ssit_valid_next[];
      int unsigned ssit_set_next[];
      bit lfst_valid_next[];
      int unsigned lfst_store_next[];
      uop_record_t load_next[];
      uop_record_t store_next[];
      uop_record_t read_now[$];
      csl_predict_t predicted;

      bank_next = bank_counter;
      nfs_next = nfs_counter;
      ssit_valid_next = ssit_valid;
      ssit_set_next = ssit_set;
      lfst_valid_next = lfst_valid;
      lfst_store_next = lfst_store;
      load_next = load_record;
      store_next = store_record;

      // Path history seen by each slot
      path_end = path;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        slot_path[k] = path_end;
        if (in.fire && in.dispatch.slot[k].valid && is_bank_op(in.dispatch.slot[k].op))
          path_end = ((path_end << 1) | int'(^in.dispatch.slot[k].pc[9:2])) % bank_size;
      end

      // Predict the group
      predicted = '0;
      foreach (legal_wait[k]) legal_wait[k].delete();
      if (in.fire) begin
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          csl_dispatch_slot_t slot;
          int unsigned key;
          bit [1:0] bank;
          slot = in.dispatch.slot[k];
          if (!slot.valid || !is_bank_op(slot.op)) continue;
          key  = key_of(slot.pc);
          bank = 0;
          for (int j = 0; j < bits; j++) begin
            bit [2:0] votes;
            for (int t = 0; t < 3; t++) votes[t] = vote(j, t, key, slot_path[k]);
            bank[j] = majority(votes);
          end
          predicted.slot[k].valid = 1;
          predicted.slot[k].bank  = variant_b ? {bank[0], 1'b0} : bank;
          if (slot.op == MEM_STORE) begin
            predicted.slot[k].nfs = nfs_counter[key%nfs_size] == 7;
          end else if (ssit_valid[key%ssit_size]) begin
            int unsigned set;
            set = ssit_set[key%ssit_size];
            if (lfst_valid[set]) begin
              predicted.slot[k].wait_valid = 1;
              predicted.slot[k].wait_sq_id = sq_id_t'(lfst_store[set]);
            end
            for (int j = 0; j < k; j++) begin
              int unsigned other;
              other = key_of(in.dispatch.slot[j].pc) % ssit_size;
              if (in.dispatch.slot[j].valid && in.dispatch.slot[j].op == MEM_STORE &&
                  ssit_valid[other] && ssit_set[other] == set) begin
                predicted.slot[k].wait_valid = 1;
                predicted.slot[k].wait_sq_id = in.ids.slot[j].sq_id;
              end
            end
          end

          // Stores that a wait may name whatever the tables hold
          if (slot.op == MEM_LOAD) begin
            foreach (store_record[i]) begin
              if (store_record[i].live) legal_wait[k].push_back(store_record[i].id);
            end
            for (int j = 0; j < k; j++) begin
              if (in.dispatch.slot[j].valid && in.dispatch.slot[j].op inside {MEM_STORE, MEM_SC})
                legal_wait[k].push_back(int'(in.ids.slot[j].sq_id));
            end
          end
        end
      end

      // Train from the records read last cycle
      train(bank_next, nfs_next, ssit_valid_next, ssit_set_next);

      // Read the records of this cycle's retirees, loads first
      for (int n = 0; n < int'(in.commit_loads); n++) begin
        read_now.push_back(load_record[index_of(load_head, lq_depth)]);
        load_next[index_of(load_head, lq_depth)].live = 0;
        load_head = advance(load_head, lq_depth);
      end
      for (int n = 0; n < int'(in.commit_stores); n++) begin
        read_now.push_back(store_record[index_of(store_head, sq_depth)]);
        store_next[index_of(store_head, sq_depth)].live = 0;
        foreach (lfst_valid[s]) begin
          if (lfst_valid[s] && lfst_store[s] == store_head) lfst_valid_next[s] = 0;
        end
        store_head = advance(store_head, sq_depth);
      end

      // Flush the stores that are still uncommitted and not older than the point
      if (in.flush) begin
        foreach (store_next[i]) begin
          if (store_next[i].live && !entry_before(store_next[i].id, in.flush_sq_id, sq_depth))
            store_next[i].live = 0;
        end
        foreach (lfst_valid[s]) begin
          if (lfst_valid[s] && !entry_before(lfst_store[s], in.flush_sq_id, sq_depth))
            lfst_valid_next[s] = 0;
        end
      end

      // Note what the executing µops show
      for (int b = 0; b < SLICES; b++) begin
        csl_e3_t e3;
        e3 = in.e3[b];
        if (e3.valid && !e3.uop.part && e3.uop.kind == UOP_LOAD) begin
          int unsigned i;
          i = index_of(e3.uop.lq_id, lq_depth);
          if (load_record[i].live && load_record[i].id == e3.uop.lq_id) begin
            load_next[i].seen_e3 = 1;
            load_next[i].actual  = actual_bits(e3.uop.va);
          end
        end
        if (e3.valid && !e3.uop.part && e3.uop.kind == UOP_STORE && store_named(e3.uop.sq_id)) begin
          store_next[index_of(e3.uop.sq_id, sq_depth)].seen_e3 = 1;
          store_next[index_of(e3.uop.sq_id, sq_depth)].actual  = actual_bits(e3.uop.va);
        end
        if (e3.valid && e3.uop.kind == UOP_LOAD) begin
          for (int y = 0; y < GRANULE_BYTES; y++) begin
            if (e3.fwd.stb1[y] && store_named(e3.fwd.sq_id[y]))
              store_next[index_of(e3.fwd.sq_id[y], sq_depth)].needed = 1;
          end
        end
        if (in.check_valid[b] && in.check[b].wait_store && store_named(in.check[b].wait_sq_id))
          store_next[index_of(in.check[b].wait_sq_id, sq_depth)].needed = 1;
      end

      // Ordering reports, the highest slice last
      for (int b = 0; b < SLICES; b++) begin
        if (in.order_valid[b] && store_named(in.order_sq_id[b])) begin
          store_next[index_of(in.order_sq_id[b], sq_depth)].reported = 1;
          store_next[index_of(in.order_sq_id[b], sq_depth)].load_key =
              load_record[index_of(in.order_lq_id[b], lq_depth)].key;
        end
      end

      // Write the records of the group and its last fetched stores
      if (in.fire) begin
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          csl_dispatch_slot_t slot;
          uop_record_t r;
          slot = in.dispatch.slot[k];
          if (!slot.valid) continue;
          r = blank(slot.op);
          r.live = 1;
          r.key = key_of(slot.pc);
          r.path = slot_path[k];
          for (int j = 0; j < bits; j++) begin
            for (int t = 0; t < 3; t++) r.votes[j][t] = vote(j, t, r.key, slot_path[k]);
          end
          if (slot.op inside {MEM_LOAD, MEM_LR, MEM_AMO}) begin
            r.id = in.ids.slot[k].lq_id;
            load_next[index_of(r.id, lq_depth)] = r;
          end
          if (slot.op inside {MEM_STORE, MEM_SC}) begin
            r.id = in.ids.slot[k].sq_id;
            store_next[index_of(r.id, sq_depth)] = r;
          end
          if (slot.op == MEM_STORE && ssit_valid[r.key%ssit_size]) begin
            lfst_valid_next[ssit_set[r.key%ssit_size]] = 1;
            lfst_store_next[ssit_set[r.key%ssit_size]] = r.id;
          end
        end
        path = path_end;
      end

      // Clock edge
      bank_counter = bank_next;
      nfs_counter = nfs_next;
      ssit_valid = ssit_valid_next;
      ssit_set = ssit_set_next;
      lfst_valid = lfst_valid_next;
      lfst_store = lfst_store_next;
      load_record = load_next;
      store_record = store_next;
      trained_next = read_now;
      expected = predicted;
    endfunction
  endclass

endpackage
