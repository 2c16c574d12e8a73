// STB1 reference model

package csl_stb1_ref_pkg;
  import csl_pkg::*;

  typedef struct {
    longint unsigned va;
    longint unsigned pa;
    bit              translated;
    byte unsigned    mask;
    byte unsigned    data[GRANULE_BYTES];
    int unsigned     sq;
    int unsigned     part;
  } record_t;

  // Per-byte result of a search, by allocation serial
  typedef struct {
    bit              found[GRANULE_BYTES];
    longint unsigned serial[GRANULE_BYTES];
  } search_t;

  // Inputs of one cycle
  typedef struct {
    bit              alloc;
    longint unsigned alloc_va;
    byte unsigned    alloc_mask;
    byte unsigned    alloc_data[GRANULE_BYTES];
    int unsigned     alloc_sq;
    int unsigned     alloc_part;
    bit              translate_ok;
    longint unsigned translate_pa;
    bit              search;
    longint unsigned search_va;
    longint unsigned load_pa;
    bit              leave;
    int unsigned     leave_sq;
    int unsigned     leave_part;
    bit              flush;
    int unsigned     flush_sq;
    bit              purge;
  } inputs_t;

  class csl_stb1_ref;
    int unsigned     capacity;
    int unsigned     sq_depth;
    record_t         records[longint unsigned];
    longint unsigned live                      [$];
    longint unsigned next_serial;
    bit              last_valid;
    longint unsigned last_serial;
    int unsigned     evictions;

    function new(int unsigned capacity, int unsigned sq_depth);
      this.capacity = capacity;
      this.sq_depth = sq_depth;
      reset();
    endfunction

    function void reset();
      records.delete();
      live.delete();
      next_serial = 0;
      last_valid  = 1'b0;
    endfunction

    // Program order of a live entry a against a flush point b: a is older when
    // b lies at most one queue depth ahead of a on the doubled ring. A point
    // exactly one depth ahead is the tail of a full STB2 whose head is a, and
    // that head stays.
    function bit older(int unsigned a, int unsigned b);
      int unsigned ring;
      int unsigned pos_a;
      int unsigned pos_b;
      int unsigned ahead;
      ring  = 2 * sq_depth;
      pos_a = (a >> SQ_IDX_W) * sq_depth + (a & ((1 << SQ_IDX_W) - 1));
      pos_b = (b >> SQ_IDX_W) * sq_depth + (b & ((1 << SQ_IDX_W) - 1));
      ahead = (pos_b + ring - pos_a) % ring;
      return ahead > 0 && ahead <= sq_depth;
    endfunction

    function bit killed(int unsigned sq, inputs_t in);
      return in.purge || (in.flush && !older(sq, in.flush_sq));
    endfunction

    // A part's entry goes when that part enters the write buffer, lower part first
    function bit left(record_t entry, inputs_t in);
      if (!in.leave || entry.sq != in.leave_sq) return 1'b0;
      return entry.part == in.leave_part;
    endfunction

    // Newest live entry covering each byte
    function search_t search(longint unsigned va);
      search_t result;
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        result.found[b]  = 1'b0;
        result.serial[b] = 0;
        foreach (live[k]) begin
          record_t entry;
          entry = records[live[k]];
          if (entry.va == va && entry.mask[b]) begin
            result.found[b]  = 1'b1;
            result.serial[b] = live[k];
          end
        end
      end
      return result;
    endfunction

    // Bytes kept in E3, from the state at the start of that cycle
    function void resolve(search_t found, longint unsigned load_pa, output byte unsigned mask,
                          output byte unsigned data[GRANULE_BYTES],
                          output int unsigned sq[GRANULE_BYTES]);
      mask = 0;
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        data[b] = 0;
        sq[b]   = 0;
        if (found.found[b]) begin
          record_t entry;
          entry = records[found.serial[b]];
          if (entry.translated && entry.pa == load_pa) begin
            mask[b] = 1'b1;
            data[b] = entry.data[b];
            sq[b]   = entry.sq;
          end
        end
      end
    endfunction

    function bit present(longint unsigned serial);
      foreach (live[k]) if (live[k] == serial) return 1'b1;
      return 1'b0;
    endfunction

    // Apply the allocation, translation and invalidations of one cycle
    function void step(inputs_t in);
      longint unsigned victim;
      bit full;
      longint unsigned kept[$];
      full   = live.size() == capacity;
      victim = full ? live[0] : 0;

      // Translation of the part allocated in the previous cycle
      if (last_valid) begin
        records[last_serial].translated = in.translate_ok;
        records[last_serial].pa = in.translate_pa;
      end

      // Invalidate the entries held at the start of the cycle
      foreach (live[k]) begin
        bit gone;
        gone = killed(records[live[k]].sq, in) || left(records[live[k]], in);
        if (last_valid && live[k] == last_serial && !in.translate_ok) gone = 1'b1;
        if (in.alloc && full && live[k] == victim) gone = 1'b1;
        if (in.alloc && records[live[k]].sq == in.alloc_sq &&
            records[live[k]].part == in.alloc_part) begin
          gone = 1'b1;
        end
        if (!gone) kept.push_back(live[k]);
      end
      if (in.alloc && full) evictions++;
      live = kept;

      // Allocate the new entry
      last_valid = 1'b0;
      if (in.alloc) begin
        record_t entry;
        entry.va = in.alloc_va;
        entry.pa = 0;
        entry.translated = 1'b0;
        entry.mask = in.alloc_mask;
        foreach (entry.data[b]) entry.data[b] = in.alloc_data[b];
        entry.sq = in.alloc_sq;
        entry.part = in.alloc_part;
        records[next_serial] = entry;
        if (!killed(in.alloc_sq, in) && !(in.leave && in.leave_sq == in.alloc_sq)) begin
          live.push_back(next_serial);
          last_valid  = 1'b1;
          last_serial = next_serial;
        end
        next_serial++;
      end
    endfunction
  endclass

endpackage
