// Predictor reference model

package csl_pred_ref_pkg;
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

  class pred_ref;
    // Sizes
    int unsigned lq_entries;
    int unsigned sq_entries;
    int unsigned bank_entries;
    int unsigned nfs_entries;
    int unsigned set_entries;
    int unsigned lfst_entries;
    int unsigned key_bits;
    int unsigned bank_index_bits;
    int unsigned bits;
    bit          variant_b;

    // Tables
    int unsigned counter         [];
    int unsigned history         [2 ];
    int unsigned nfs_counter     [];
    bit          ssit_valid      [];
    int unsigned ssit_set        [];
    bit          lfst_valid      [];
    sq_id_t      lfst_sq_id      [];

    // Records
    typedef struct {
      int unsigned key;
      int unsigned history[2];
      bit [2:0]    vote[2];
      bit          train;
      bit          resolved;
      int unsigned bank;
      bit          wrap;
      bit          needed;
      bit          violated;
      int unsigned load_key;
    } record_t;

    record_t lq_record[];
    record_t sq_record[];
    lq_id_t  lq_head;
    sq_id_t  sq_head;

    // Retired last cycle, trained in this one
    typedef struct {
      bit      bank_valid;
      bit      nfs_valid;
      bit      set_valid;
      record_t record;
    } retired_t;

    retired_t retired[$];

    // Expected predict_o of the next cycle
    csl_predict_t expected;

    function new(int unsigned lq_entries, int unsigned sq_entries, int unsigned bank_entries,
                 int unsigned nfs_entries, int unsigned set_entries, bit variant_b);
      this.lq_entries = lq_entries;
      this.sq_entries = sq_entries;
      this.bank_entries = bank_entries;
      this.nfs_entries = nfs_entries;
      this.set_entries = set_entries;
      this.lfst_entries = set_entries / 8;
      this.bank_index_bits = $clog2(bank_entries);
      this.key_bits = bank_index_bits;
      if ($clog2(nfs_entries) > key_bits) key_bits = $clog2(nfs_entries);
      if ($clog2(set_entries) > key_bits) key_bits = $clog2(set_entries);
      this.variant_b = variant_b;
      this.bits = variant_b ? 1 : 2;
      counter = new[6 * bank_entries];
      nfs_counter = new[nfs_entries];
      ssit_valid = new[set_entries];
      ssit_set = new[set_entries];
      lfst_valid = new[lfst_entries];
      lfst_sq_id = new[lfst_entries];
      lq_record = new[lq_entries];
      sq_record = new[sq_entries];
      reset();
    endfunction

    function void reset();
      history[0] = 0;
      history[1] = 0;
      foreach (counter[e]) counter[e] = 1;
      foreach (nfs_counter[e]) nfs_counter[e] = 0;
      foreach (ssit_valid[e]) begin
        ssit_valid[e] = 0;
        ssit_set[e]   = 0;
      end
      foreach (lfst_valid[e]) begin
        lfst_valid[e] = 0;
        lfst_sq_id[e] = '0;
      end
      foreach (lq_record[i]) lq_record[i] = blank();
      foreach (sq_record[i]) sq_record[i] = blank();
      lq_head = '0;
      sq_head = '0;
      retired.delete();
      expected = '0;
    endfunction

    static function record_t blank();
      record_t r;
      r.key = 0;
      r.history[0] = 0;
      r.history[1] = 0;
      r.vote[0] = 0;
      r.vote[1] = 0;
      r.train = 0;
      r.resolved = 0;
      r.bank = 0;
      r.wrap = 0;
      r.needed = 0;
      r.violated = 0;
      r.load_key = 0;
      return r;
    endfunction

    // Counter of bit j, table t, entry e
    function int unsigned slot_of(int unsigned j, int unsigned t, int unsigned e);
      return (j * 3 + t) * bank_entries + e;
    endfunction

    // Identifier helpers
    static function bit older_sq(sq_id_t a, sq_id_t b);
      if (a[SQ_ID_W-1] == b[SQ_ID_W-1]) return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
      return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
    endfunction

    function lq_id_t next_lq(lq_id_t id);
      if (id[LQ_IDX_W-1:0] == lq_entries - 1) return {~id[LQ_ID_W-1], {LQ_IDX_W{1'b0}}};
      return id + 1;
    endfunction

    function sq_id_t next_sq(sq_id_t id);
      if (id[SQ_IDX_W-1:0] == sq_entries - 1) return {~id[SQ_ID_W-1], {SQ_IDX_W{1'b0}}};
      return id + 1;
    endfunction

    // Key and indices
    function int unsigned key_of(logic [63:0] pc);
      logic [63:0] mask;
      mask = (64'd1 << key_bits) - 1;
      return int'(((pc >> 1) ^ (pc >> (key_bits + 1))) & mask);
    endfunction

    function int unsigned bank_index(int unsigned table_id, int unsigned key, int unsigned hist);
      int unsigned n;
      int unsigned mask;
      int unsigned k;
      int unsigned rotated;
      int unsigned reversed;
      n = bank_index_bits;
      mask = (1 << n) - 1;
      k = key & mask;
      if (table_id == 0) return k;
      if (table_id == 1) return k ^ hist;
      rotated  = ((k << 1) | (k >> (n - 1))) & mask;
      reversed = 0;
      for (int b = 0; b < n; b++) begin
        if (hist[b]) reversed |= 1 << (n - 1 - b);
      end
      return rotated ^ reversed;
    endfunction

    static function bit majority(bit [2:0] vote);
      return (vote[0] + vote[1] + vote[2]) >= 2;
    endfunction

    function int unsigned bank_bits_of(logic [63:0] va);
      return variant_b ? int'(va[6]) : int'(va[7:6]);
    endfunction

    // Advance one clock edge with the inputs of that cycle
    function void step(cycle_in_t in);
      csl_predict_t next_expected;
      record_t lq_next[];
      record_t sq_next[];
      bit lfst_next_valid[];
      sq_id_t lfst_next_sq_id[];
      int unsigned counter_next[];
      int unsigned history_next[2];
      int unsigned nfs_next[];
      bit ssit_next_valid[];
      int unsigned ssit_next_set[];
      retired_t retiring[$];
      int unsigned slot_hist[DISPATCH_WIDTH];
      int unsigned path_after;

      // Path history before each slot, one PC parity bit for each load and store
      path_after = history[0];
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        csl_dispatch_slot_t slot;
        slot = in.dispatch.slot[k];
        slot_hist[k] = path_after;
        if (slot.valid && (slot.op inside {MEM_LOAD, MEM_STORE})) begin
          path_after = ((path_after << 1) | int'(^slot.pc[9:2])) & ((1 << bank_index_bits) - 1);
        end
      end

      // Predict the group from the tables at the start of the cycle
      next_expected = '0;
      if (in.fire) begin
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          csl_dispatch_slot_t slot;
          int unsigned key;
          slot = in.dispatch.slot[k];
          key  = key_of(slot.pc);
          if (slot.valid && (slot.op inside {MEM_LOAD, MEM_STORE})) begin
            int unsigned bank;
            bank = 0;
            next_expected.slot[k].valid = 1;
            for (int j = 0; j < bits; j++) begin
              bit [2:0] vote;
              for (int t = 0; t < 3; t++) begin
                vote[t] = counter[slot_of(j, t, bank_index(t, key, slot_hist[k]))] >= 2;
              end
              if (majority(vote)) bank |= 1 << j;
            end
            next_expected.slot[k].bank = variant_b ? 2'(bank << 1) : 2'(bank);
            if (slot.op == MEM_STORE) begin
              next_expected.slot[k].nfs = nfs_counter[key%nfs_entries] == 7;
            end else begin
              int unsigned index;
              index = key % set_entries;
              if (ssit_valid[index]) begin
                int unsigned set;
                set = ssit_set[index];
                if (lfst_valid[set]) begin
                  next_expected.slot[k].wait_valid = 1;
                  next_expected.slot[k].wait_sq_id = lfst_sq_id[set];
                end
                for (int j = 0; j < k; j++) begin
                  int unsigned other;
                  other = key_of(in.dispatch.slot[j].pc) % set_entries;
                  if (in.dispatch.slot[j].valid && (in.dispatch.slot[j].op == MEM_STORE) &&
                      ssit_valid[other] && (ssit_set[other] == set)) begin
                    next_expected.slot[k].wait_valid = 1;
                    next_expected.slot[k].wait_sq_id = in.ids.slot[j].sq_id;
                  end
                end
              end
            end
          end
        end
      end

      // Copy the state to update
      lq_next = lq_record;
      sq_next = sq_record;
      lfst_next_valid = lfst_valid;
      lfst_next_sq_id = lfst_sq_id;
      counter_next = counter;
      history_next[0] = in.fire ? path_after : history[0];
      history_next[1] = history_next[0];
      nfs_next = nfs_counter;
      ssit_next_valid = ssit_valid;
      ssit_next_set = ssit_set;

      // Train from the µops retired in the previous cycle
      begin
        int dir[int unsigned];
        int nfs_dir[int unsigned];
        foreach (retired[p]) begin
          if (retired[p].bank_valid) begin
            for (int j = 0; j < bits; j++) begin
              bit outcome;
              bit correct;
              outcome = retired[p].record.bank[j];
              correct = majority(retired[p].record.vote[j]) == outcome;
              for (int t = 0; t < 3; t++) begin
                if (!correct || (retired[p].record.vote[j][t] == outcome)) begin
                  dir[slot_of(j, t, bank_index(t, retired[p].record.key,
                                               retired[p].record.history[j]))] = outcome;
                end
              end
            end
          end
        end
        foreach (dir[e]) begin
          if (dir[e] != 0 && counter[e] < 3) counter_next[e] = counter[e] + 1;
          if (dir[e] == 0 && counter[e] > 0) counter_next[e] = counter[e] - 1;
        end
        foreach (retired[p]) begin
          if (retired[p].nfs_valid)
            nfs_dir[retired[p].record.key%nfs_entries] = retired[p].record.needed;
        end
        foreach (nfs_dir[e]) begin
          if (nfs_dir[e]) nfs_next[e] = 0;
          else if (nfs_counter[e] < 7) nfs_next[e] = nfs_counter[e] + 1;
        end
        foreach (retired[p]) begin
          if (retired[p].set_valid) begin
            int unsigned load_index;
            int unsigned store_index;
            int unsigned set;
            load_index  = retired[p].record.load_key % set_entries;
            store_index = retired[p].record.key % set_entries;
            if (ssit_valid[load_index] && ssit_valid[store_index]) begin
              set = (ssit_set[load_index] < ssit_set[store_index]) ? ssit_set[load_index]
                                                                   : ssit_set[store_index];
            end else if (ssit_valid[load_index]) begin
              set = ssit_set[load_index];
            end else if (ssit_valid[store_index]) begin
              set = ssit_set[store_index];
            end else begin
              set = retired[p].record.key % lfst_entries;
            end
            ssit_next_valid[load_index] = 1;
            ssit_next_set[load_index] = set;
            ssit_next_valid[store_index] = 1;
            ssit_next_set[store_index] = set;
          end
        end
      end

      // Read the records of the µops retiring now, loads first
      begin
        lq_id_t lq_id;
        sq_id_t sq_id;
        lq_id = lq_head;
        for (int j = 0; j < in.commit_loads; j++) begin
          retired_t r;
          r.record = lq_record[lq_id[LQ_IDX_W-1:0]];
          r.bank_valid = r.record.train && r.record.resolved;
          r.nfs_valid = 0;
          r.set_valid = 0;
          retiring.push_back(r);
          lq_id = next_lq(lq_id);
        end
        lq_head = lq_id;
        sq_id   = sq_head;
        for (int c = 0; c < in.commit_stores; c++) begin
          retired_t r;
          r.record = sq_record[sq_id[SQ_IDX_W-1:0]];
          r.bank_valid = r.record.train && r.record.resolved;
          r.nfs_valid = r.record.train;
          r.set_valid = r.record.train && r.record.violated;
          retiring.push_back(r);

          // Drop the store from the LFST
          foreach (lfst_valid[e]) begin
            if (lfst_valid[e] && (lfst_sq_id[e] == sq_id)) lfst_next_valid[e] = 0;
          end
          sq_id = next_sq(sq_id);
        end
        sq_head = sq_id;
      end

      // Drop flushed stores from the LFST
      if (in.flush) begin
        foreach (lfst_valid[e]) begin
          if (lfst_valid[e] && !older_sq(lfst_sq_id[e], in.flush_sq_id)) lfst_next_valid[e] = 0;
        end
      end

      // Resolve banks in E3 and collect forwarding evidence
      for (int b = 0; b < SLICES; b++) begin
        csl_e3_t e3;
        e3 = in.e3[b];
        if (e3.valid && !e3.uop.part && (e3.uop.kind == UOP_LOAD)) begin
          lq_next[e3.uop.lq_id[LQ_IDX_W-1:0]].resolved = 1;
          lq_next[e3.uop.lq_id[LQ_IDX_W-1:0]].bank = bank_bits_of(e3.uop.va);
        end
        if (e3.valid && !e3.uop.part && (e3.uop.kind == UOP_STORE)) begin
          sq_next[e3.uop.sq_id[SQ_IDX_W-1:0]].resolved = 1;
          sq_next[e3.uop.sq_id[SQ_IDX_W-1:0]].bank = bank_bits_of(e3.uop.va);
        end
        if (e3.valid && (e3.uop.kind == UOP_LOAD)) begin
          for (int y = 0; y < GRANULE_BYTES; y++) begin
            if (e3.fwd.stb1[y] && owns(e3.fwd.sq_id[y])) begin
              sq_next[e3.fwd.sq_id[y][SQ_IDX_W-1:0]].needed = 1;
            end
          end
        end
        if (in.check_valid[b] && in.check[b].wait_store && owns(in.check[b].wait_sq_id)) begin
          sq_next[in.check[b].wait_sq_id[SQ_IDX_W-1:0]].needed = 1;
        end
        if (in.order_valid[b]) begin
          int unsigned index;
          index = in.order_sq_id[b][SQ_IDX_W-1:0];
          if (owns(in.order_sq_id[b])) begin
            sq_next[index].violated = 1;
            sq_next[index].load_key = lq_record[in.order_lq_id[b][LQ_IDX_W-1:0]].key;
          end
        end
      end

      // Allocate the records of the group and point the LFST at its stores
      if (in.fire) begin
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          csl_dispatch_slot_t slot;
          record_t r;
          slot = in.dispatch.slot[k];
          r = blank();
          r.key = key_of(slot.pc);
          for (int j = 0; j < bits; j++) begin
            r.history[j] = slot_hist[k];
            for (int t = 0; t < 3; t++) begin
              r.vote[j][t] = counter[slot_of(j, t, bank_index(t, r.key, slot_hist[k]))] >= 2;
            end
          end
          if (slot.valid && (slot.op inside {MEM_LOAD, MEM_LR, MEM_AMO})) begin
            r.train = slot.op == MEM_LOAD;
            lq_next[in.ids.slot[k].lq_id[LQ_IDX_W-1:0]] = r;
          end
          if (slot.valid && (slot.op inside {MEM_STORE, MEM_SC})) begin
            r.train = slot.op == MEM_STORE;
            r.wrap = in.ids.slot[k].sq_id[SQ_ID_W-1];
            sq_next[in.ids.slot[k].sq_id[SQ_IDX_W-1:0]] = r;
          end
          if (slot.valid && (slot.op == MEM_STORE) && ssit_valid[r.key%set_entries]) begin
            lfst_next_valid[ssit_set[r.key%set_entries]] = 1;
            lfst_next_sq_id[ssit_set[r.key%set_entries]] = in.ids.slot[k].sq_id;
          end
        end
      end

      // Clock edge
      lq_record = lq_next;
      sq_record = sq_next;
      lfst_valid = lfst_next_valid;
      lfst_sq_id = lfst_next_sq_id;
      counter = counter_next;
      history[0] = history_next[0];
      history[1] = history_next[1];
      nfs_counter = nfs_next;
      ssit_valid = ssit_next_valid;
      ssit_set = ssit_next_set;
      retired = retiring;
      expected = next_expected;
    endfunction

    // The record of an SQ index belongs to this id
    function bit owns(sq_id_t id);
      return sq_record[id[SQ_IDX_W-1:0]].wrap == id[SQ_ID_W-1];
    endfunction

    // Prediction of a lone slot from the current tables, for directed checks
    function int unsigned nfs_of(logic [63:0] pc);
      return nfs_counter[key_of(pc)%nfs_entries];
    endfunction
  endclass

endpackage
