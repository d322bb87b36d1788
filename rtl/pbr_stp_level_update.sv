// =============================================================================
// pbr_stp_level_update.sv : one level record's cross test and update
// =============================================================================

module pbr_stp_level_update
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input levels_t     record,
    input stp_change_t change,
    input logic        check,

    output logic                  crosses,
    output logic    [LEVEL_W-1:0] level,
    output logic                  set_price,
    output levels_t               commit_record,
    output levels_t               hold_record,
    output logic                  commit_empty
);

  // ---------------------------------------------------------------------------
  // Sides of the op
  // ---------------------------------------------------------------------------
  side_levels_t              own;
  side_levels_t              other;
  logic         [LEVELS-1:0] own_used;
  logic         [LEVELS-1:0] other_used;

  assign own   = record[change.sell];
  assign other = record[~change.sell];

  for (genvar i = 0; i < LEVELS; i++) begin : g_used
    assign own_used[i]   = own[i].count != '0;
    assign other_used[i] = other[i].count != '0;
  end

  // ---------------------------------------------------------------------------
  // Compares
  // ---------------------------------------------------------------------------
  // Each less-than is the sign of a - b on a prefix adder, with the carry in
  // through a low bit set in both operands. Synthesis builds the plain
  // operator as a ripple chain, and these follow the forwarding select.
  function automatic logic [PRICE_W:0] extend(input logic [PRICE_W-1:0] value);
    return {value[PRICE_W-1], value};
  endfunction

  logic [LEVELS-1:0] own_below;
  logic [LEVELS-1:0] own_equal;
  logic [LEVELS-1:0] other_below;
  logic [LEVELS-1:0] other_equal;

  for (genvar i = 0; i < LEVELS; i++) begin : g_price
    // Only the sign is read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PRICE_W+1:0] own_difference;
    logic [PRICE_W+1:0] other_difference;
    /* verilator lint_on UNUSEDSIGNAL */

    pbr_prefix_adder #(
        .WIDTH(PRICE_W + 2)
    ) u_own (
        .a  ({extend(own[i].price), 1'b1}),
        .b  ({~extend(change.price), 1'b1}),
        .sum(own_difference)
    );

    pbr_prefix_adder #(
        .WIDTH(PRICE_W + 2)
    ) u_other (
        .a  ({extend(other[i].price), 1'b1}),
        .b  ({~extend(change.price), 1'b1}),
        .sum(other_difference)
    );

    assign own_below[i]   = own_difference[PRICE_W+1];
    assign own_equal[i]   = own[i].price == change.price;
    assign other_below[i] = other_difference[PRICE_W+1];
    assign other_equal[i] = other[i].price == change.price;
  end

  // Own levels against each other, lower index first
  logic [LEVELS-1:0][LEVELS-1:0] pair_below;
  logic [LEVELS-1:0][LEVELS-1:0] pair_equal;

  for (genvar i = 0; i < LEVELS; i++) begin : g_row
    for (genvar j = 0; j < LEVELS; j++) begin : g_column
      if (i < j) begin : g_compare
        // Only the sign is read
        /* verilator lint_off UNUSEDSIGNAL */
        logic [PRICE_W+1:0] difference;
        /* verilator lint_on UNUSEDSIGNAL */

        pbr_prefix_adder #(
            .WIDTH(PRICE_W + 2)
        ) u_pair (
            .a  ({extend(own[i].price), 1'b1}),
            .b  ({~extend(own[j].price), 1'b1}),
            .sum(difference)
        );

        assign pair_below[i][j] = difference[PRICE_W+1];
        assign pair_equal[i][j] = own[i].price == own[j].price;
      end else if (i > j) begin : g_mirror
        assign pair_below[i][j] = ~pair_below[j][i] & ~pair_equal[j][i];
        assign pair_equal[i][j] = pair_equal[j][i];
      end else begin : g_self
        assign pair_below[i][j] = 1'b0;
        assign pair_equal[i][j] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cross test against the other side
  // ---------------------------------------------------------------------------
  logic [LEVELS-1:0] crossing;

  assign crossing = change.sell ? other_used & ~other_below :
      other_used & (other_below | other_equal);
  assign crosses = check & change.add & (crossing != '0);

  // ---------------------------------------------------------------------------
  // Level taken by the add
  // ---------------------------------------------------------------------------
  // A level is more aggressive than another when it is priced higher on the
  // buy side and lower on the sell side. Ties between used levels cannot
  // arise, and would go to the lower index.
  logic [LEVELS-1:0] exact;
  logic [LEVELS-1:0] at_or_beyond;
  logic [LEVELS-1:0] nearest;
  logic [LEVELS-1:0] outermost;
  logic [LEVELS-1:0] take;

  assign exact        = own_used & own_equal;
  assign at_or_beyond = change.sell ? own_below | own_equal : ~own_below;

  always_comb begin
    for (int i = 0; i < LEVELS; i++) begin
      nearest[i]   = at_or_beyond[i];
      outermost[i] = 1'b1;
      for (int j = 0; j < LEVELS; j++) begin
        logic i_beyond;
        logic j_beyond;
        logic tie_lost;
        i_beyond = change.sell ? pair_below[i][j] : pair_below[j][i];
        j_beyond = change.sell ? pair_below[j][i] : pair_below[i][j];
        tie_lost = pair_equal[i][j] & (j < i);
        if (j != i) begin
          if (at_or_beyond[j] && (i_beyond || tie_lost)) nearest[i] = 1'b0;
          if (j_beyond || tie_lost) outermost[i] = 1'b0;
        end
      end
    end
  end

  function automatic logic [LEVELS-1:0] lowest(input logic [LEVELS-1:0] bits);
    logic [LEVELS-1:0] result;
    result = '0;
    for (int i = LEVELS - 1; i >= 0; i--) begin
      if (bits[i]) result = LEVELS'(1) << i;
    end
    return result;
  endfunction

  always_comb begin
    if (exact != '0) begin
      take      = lowest(exact);
      set_price = 1'b0;
    end else if (own_used != '1) begin
      take      = lowest(~own_used);
      set_price = 1'b1;
    end else if (at_or_beyond != '0) begin
      take      = nearest;
      set_price = 1'b0;
    end else begin
      take      = outermost;
      set_price = 1'b1;
    end
  end

  always_comb begin
    level = '0;
    for (int i = 0; i < LEVELS; i++) begin
      if (take[i]) level = LEVEL_W'(i);
    end
  end

  // ---------------------------------------------------------------------------
  // Records after the op
  // ---------------------------------------------------------------------------
  // Both versions of one order can share a level, so a removal takes up to two
  side_levels_t own_hold;

  always_comb begin
    for (int i = 0; i < LEVELS; i++) begin
      logic [LEVEL_COUNT_W-1:0] removed;
      removed = LEVEL_COUNT_W'(change.remove_current && change.current_level == LEVEL_W'(i)) +
          LEVEL_COUNT_W'(change.remove_pending && change.pending_level == LEVEL_W'(i));
      own_hold[i].price = own[i].price;
      own_hold[i].count = own[i].count - removed;
    end
  end

  always_comb begin
    hold_record = record;
    hold_record[change.sell] = own_hold;
  end

  // The level table applies the add a cycle later from the same function
  assign commit_record = change.add ?
      add_version(hold_record, change.sell, level, set_price, change.price) : hold_record;

  function automatic logic empty(input levels_t levels);
    logic result;
    result = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < LEVELS; i++) begin
        if (levels[s][i].count != '0) result = 1'b0;
      end
    end
    return result;
  endfunction

  // An add always leaves a version counted
  assign commit_empty = ~change.add & empty(hold_record);

endmodule
