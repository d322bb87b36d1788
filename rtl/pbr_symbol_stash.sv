// =============================================================================
// pbr_symbol_stash.sv : 16-entry symbol stash CAM in flops
// =============================================================================

module pbr_symbol_stash
  import pbr_pkg::*;
  import pbr_symbol_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep,

    // Lookup compare in c3
    input  logic [    KEY_W-1:0] lookup_key,
    output logic                 lookup_hit,
    output logic [SYM_IDX_W-1:0] lookup_idx,
    output logic [  CLASS_W-1:0] lookup_tick,
    output logic [  CLASS_W-1:0] lookup_lot,

    // Inserter compare and read
    input  logic       [           KEY_W-1:0] find_key,
    output logic                              find_hit,
    output logic       [STASH_POSITION_W-1:0] find_position,
    input  logic       [STASH_POSITION_W-1:0] read_position,
    output sym_entry_t                        read_entry,

    // Inserter write, one entry per cycle
    input logic                              we,
    input logic       [STASH_POSITION_W-1:0] write_position,
    input sym_entry_t                        wdata,

    output logic [STASH_DEPTH-1:0] occupied
);

  logic       [STASH_DEPTH-1:0] valid_q;
  sym_entry_t                   data_q       [STASH_DEPTH];
  sym_entry_t                   entry        [STASH_DEPTH];

  logic       [STASH_DEPTH-1:0] lookup_match;
  logic       [STASH_DEPTH-1:0] find_match;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (sweep) begin
      valid_q <= '0;
    end else if (we) begin
      valid_q[write_position] <= wdata.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (we) begin
      data_q[write_position] <= wdata;
    end
  end

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      entry[e]       = data_q[e];
      entry[e].valid = valid_q[e];
    end
  end

  assign occupied = valid_q;

  // ---------------------------------------------------------------------------
  // Lookup compare
  // ---------------------------------------------------------------------------
  // A key sits in at most one entry, so an OR of the masked entries is the mux.
  always_comb begin
    lookup_idx  = '0;
    lookup_tick = '0;
    lookup_lot  = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      lookup_match[e] = entry[e].valid && (entry[e].key == lookup_key);
      if (lookup_match[e]) begin
        lookup_idx  = lookup_idx | entry[e].sym_idx;
        lookup_tick = lookup_tick | entry[e].tick_class;
        lookup_lot  = lookup_lot | entry[e].lot_class;
      end
    end
    lookup_hit = |lookup_match;
  end

  // ---------------------------------------------------------------------------
  // Inserter compare
  // ---------------------------------------------------------------------------
  always_comb begin
    find_position = '0;
    for (int e = STASH_DEPTH - 1; e >= 0; e--) begin
      find_match[e] = entry[e].valid && (entry[e].key == find_key);
      if (find_match[e]) find_position = STASH_POSITION_W'(e);
    end
    find_hit = |find_match;
  end

  assign read_entry = entry[read_position];

endmodule
