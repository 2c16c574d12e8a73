// Cache bank reference model

package csl_dbank_ref_pkg;
  import csl_pkg::*;

  localparam int unsigned History = 4;

  typedef struct {
    byte unsigned base;
    int unsigned  count;
    longint       when[History];
    byte unsigned value[History];
  } byte_history_t;

  class csl_dbank_ref;
    byte_history_t memory[longint unsigned];
    int unsigned   seed;

    // Cached alias of each line, as the L2 records it
    int unsigned   l1_alias[longint unsigned];

    function new(int unsigned seed);
      this.seed = seed;
    endfunction

    // Memory contents before any store
    function byte unsigned initial_byte(longint unsigned pa);
      longint unsigned mix;
      mix = pa * 64'h9E37_79B9_7F4A_7C15 + longint'(seed) * 64'hC2B2_AE3D_27D4_EB4F;
      mix = mix ^ (mix >> 29);
      return mix[7:0];
    endfunction

    function void touch(longint unsigned pa);
      if (!memory.exists(pa)) begin
        byte_history_t fresh;
        fresh.base  = initial_byte(pa);
        fresh.count = 0;
        memory[pa]  = fresh;
      end
    endfunction

    // Write one byte in a cycle, keeping a short history
    function void write(longint unsigned pa, byte unsigned value, longint cycle);
      byte_history_t entry;
      touch(pa);
      entry = memory[pa];
      if (entry.count > 0 && entry.when[entry.count-1] == cycle) begin
        entry.value[entry.count-1] = value;
      end else begin
        if (entry.count == History) begin
          entry.base = entry.value[0];
          for (int i = 0; i < History - 1; i++) begin
            entry.when[i]  = entry.when[i+1];
            entry.value[i] = entry.value[i+1];
          end
          entry.count--;
        end
        entry.when[entry.count]  = cycle;
        entry.value[entry.count] = value;
        entry.count++;
      end
      memory[pa] = entry;
    endfunction

    // Value at the end of a cycle
    function byte unsigned value_at(longint unsigned pa, longint cycle);
      byte unsigned value;
      touch(pa);
      value = memory[pa].base;
      for (int unsigned i = 0; i < memory[pa].count; i++) begin
        if (memory[pa].when[i] <= cycle) value = memory[pa].value[i];
      end
      return value;
    endfunction

    function byte unsigned current(longint unsigned pa);
      return value_at(pa, 64'h7FFF_FFFF_FFFF_FFFF);
    endfunction

    // A load in E2 in cycle e sees every store before e and may see one of cycle e
    function bit load_byte_ok(longint unsigned pa, byte unsigned value, longint e2_cycle);
      return (value == value_at(pa, e2_cycle - 1)) || (value == value_at(pa, e2_cycle));
    endfunction

    function logic [LINE_BYTES-1:0][7:0] line_now(longint unsigned line);
      logic [LINE_BYTES-1:0][7:0] data;
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        data[b] = current((line << LINE_OFFSET_W) + b);
      end
      return data;
    endfunction

    // Load value from granule bytes: select, then extend
    static function logic [XLEN-1:0] load_value(logic [GRANULE_BYTES-1:0][7:0] raw, mem_size_e size,
                                                logic is_unsigned, int unsigned offset);
      int unsigned bytes;
      logic [XLEN-1:0] value;
      logic negative;
      bytes = 1 << int'(size);
      value = '0;
      for (int unsigned b = 0; b < bytes; b++) begin
        value[b*8+:8] = raw[offset+b];
      end
      negative = raw[offset+bytes-1][7];
      if (!is_unsigned && negative) begin
        for (int unsigned b = bytes; b < GRANULE_BYTES; b++) value[b*8+:8] = 8'hFF;
      end
      return value;
    endfunction

    static function logic [SET_W-1:0] line_set(longint unsigned line, int unsigned alias_bits);
      return SET_W'((alias_bits << 4) | ((line >> 2) & 'hF));
    endfunction
  endclass

endpackage
