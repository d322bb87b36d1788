// =============================================================================
// sym_tb_pkg.sv : symbol resolver testbench model and scoreboard
// =============================================================================

package sym_tb_pkg;

  import pbr_pkg::*;

  typedef bit [KEY_W-1:0] key_t;

  typedef struct packed {
    bit [SYM_IDX_W-1:0] sym_idx;
    bit [CLASS_W-1:0]   tick_class;
    bit [CLASS_W-1:0]   lot_class;
  } sym_value_t;

  class sym_model;

    sym_value_t  entries              [key_t];
    key_t        keys                 [    $];
    key_t        key_of[int unsigned];
    int unsigned free_idx             [    $];

    function new();
      reset();
    endfunction

    function void reset();
      entries.delete();
      keys.delete();
      key_of.delete();
      free_idx.delete();
      for (int unsigned i = 0; i < N_SYMBOLS; i++) free_idx.push_back(i);
      free_idx.shuffle();
    endfunction

    function int unsigned size();
      return keys.size();
    endfunction

    function bit present(key_t key);
      return entries.exists(key);
    endfunction

    function bit index_used(int unsigned idx);
      return key_of.exists(idx);
    endfunction

    function void insert(key_t key, sym_value_t value);
      int found[$];
      entries[key]                = value;
      key_of[int'(value.sym_idx)] = key;
      keys.push_back(key);
      found = free_idx.find_first_index(x) with (x == int'(value.sym_idx));
      if (found.size() != 0) free_idx.delete(found[0]);
    endfunction

    function void remove(key_t key);
      int found[$];
      sym_value_t value;
      value = entries[key];
      entries.delete(key);
      key_of.delete(int'(value.sym_idx));
      free_idx.push_back(int'(value.sym_idx));
      found = keys.find_first_index(x) with (x == key);
      if (found.size() != 0) keys.delete(found[0]);
    endfunction

    function void set_class(key_t key, bit [3:0] tick, bit [3:0] lot);
      entries[key].tick_class = tick;
      entries[key].lot_class  = lot;
    endfunction

    function key_t any_key();
      return keys[$urandom_range(keys.size()-1)];
    endfunction

    function int unsigned any_free_index();
      return free_idx[$urandom_range(free_idx.size()-1)];
    endfunction

    function int unsigned any_used_index();
      return int'(entries[any_key()].sym_idx);
    endfunction

  endclass

  typedef struct {
    bit [SEQ_W-1:0] seq;
    bit             lookup;
    key_t           key;
    bit             either;
    bit             hit_before;
    sym_value_t     value_before;
    bit             hit_after;
    sym_value_t     value_after;
  } lookup_expect_t;

  class sym_scoreboard;

    lookup_expect_t pending[$];
    int unsigned    checked;
    int unsigned    hits;
    int unsigned    errors;

    function void expect_result(lookup_expect_t item);
      pending.push_back(item);
    endfunction

    function bit same(bit hit, sym_value_t value, sym_res_t result);
      if (!hit) return !result.hit;
      return result.hit && (result.sym_idx == value.sym_idx) &&
        (result.tick_class == value.tick_class) && (result.lot_class == value.lot_class);
    endfunction

    function void check(sym_res_t result);
      lookup_expect_t item;
      bit good;
      if (pending.size() == 0) begin
        $error("result seq %0d with no op outstanding", result.seq);
        errors++;
        return;
      end
      item = pending.pop_front();
      checked++;
      if (result.hit) hits++;
      if (result.seq != item.seq) begin
        $error("result seq %0d, expected %0d", result.seq, item.seq);
        errors++;
        return;
      end
      if (!item.lookup) begin
        good = !result.hit;
      end else begin
        good = same(item.hit_before, item.value_before, result);
        if (item.either) good = good || same(item.hit_after, item.value_after, result);
      end
      if (!good) begin
        $error("seq %0d key %h: got hit %0d idx %0d tick %0d lot %0d, expected hit %0d idx %0d%s",
               result.seq, item.key, result.hit, result.sym_idx, result.tick_class,
               result.lot_class, item.hit_before, item.value_before.sym_idx,
               item.either ? " or the command's" : "");
        errors++;
      end
    endfunction

  endclass

  // Way placement of a small key cluster, for exact insert outcomes
  class cluster_model;

    key_t way_keys    [$];
    key_t stash_keys  [$];
    int   parent[int];

    function void reset();
      way_keys.delete();
      stash_keys.delete();
    endfunction

    function int vertex(bit way, key_t key);
      return (int'(way) << 20) | int'(hash_symbol(way, key));
    endfunction

    function int root(int v);
      int r;
      r = v;
      while (parent[r] != r) r = parent[r];
      return r;
    endfunction

    // Keys fit in the ways if no connected group of slots holds more keys
    // than slots
    function bit fits(key_t extra);
      int   slots[int];
      int   used [int];
      key_t all  [$];
      int   a;
      int   b;
      parent.delete();
      all = way_keys;
      all.push_back(extra);
      foreach (all[i]) begin
        a = vertex(1'b0, all[i]);
        b = vertex(1'b1, all[i]);
        if (!parent.exists(a)) parent[a] = a;
        if (!parent.exists(b)) parent[b] = b;
        a = root(a);
        b = root(b);
        if (a != b) parent[a] = b;
      end
      foreach (parent[v]) begin
        a = root(v);
        if (slots.exists(a)) slots[a] = slots[a] + 1;
        else slots[a] = 1;
      end
      foreach (all[i]) begin
        a = root(vertex(1'b0, all[i]));
        if (used.exists(a)) used[a] = used[a] + 1;
        else used[a] = 1;
      end
      foreach (used[r]) begin
        if (used[r] > slots[r]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function sym_status_e insert(key_t key);
      if (fits(key)) begin
        way_keys.push_back(key);
        return SYM_ST_DONE;
      end
      if (stash_keys.size() < STASH_DEPTH) begin
        stash_keys.push_back(key);
        return SYM_ST_DONE;
      end
      return SYM_ST_FULL;
    endfunction

  endclass

endpackage
