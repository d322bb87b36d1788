// =============================================================================
// pbr_pair_table.sv : account-symbol positions with forwarding
// =============================================================================

module pbr_pair_table
  import pbr_pkg::*;
  import pbr_pair_pkg::*;
(
    input logic clk,
    input logic rst_n,

    pbr_pair_if.pair_table bus,

    // Check and level change of the op in c7, the only fields read
    /* verilator lint_off UNUSEDSIGNAL */
    input cg_cost_t cost,
    /* verilator lint_on UNUSEDSIGNAL */

    // Level of the version that the op in c8 adds
    output logic [LEVEL_W-1:0] stp_level,

    // Sweep only
    /* verilator lint_off UNUSEDSIGNAL */
    pbr_cfg_if.unit cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  // The bucket of a write is matched ahead, outside the merge
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic view_t merge(input view_t current, input logic same_pair,
                                  input logic [BANKS-1:0] same_bucket, input write_t write);
    view_t result;
    result = current;
    if (write.we && same_pair) begin
      result.hit         = write.entry.valid;
      result.bank        = write.bank;
      result.way         = write.way;
      result.position    = write.entry.position;
      result.open_buys   = write.entry.open_buys;
      result.open_sells  = write.entry.open_sells;
      result.worst_long  = write.worst_long;
      result.worst_short = write.worst_short;
    end
    if (write.we && same_bucket[write.bank]) begin
      result.free[write.bank][write.way] = ~write.entry.valid;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Bucket RAMs, one per bank and way
  // ---------------------------------------------------------------------------
  // They are written one cycle after the commit from the last-write
  // registers, because each data bit fans out to every macro row. A read in
  // that cycle takes the write through a bypass.
  logic   [PAIR_BKT_W-1:0] sweep_bucket;
  logic                    sweep_pair;
  write_t                  pair_write;
  write_t                  last_write;
  write_t                  bypass_write;
  logic                    bypass_pair;
  logic   [     BANKS-1:0] bypass_bucket;
  entry_t                  rdata         [BANKS][PAIR_WAYS];

  assign sweep_pair   = cfg.sweep & (32'(cfg.sweep_addr) < PAIR_BUCKETS);
  assign sweep_bucket = PAIR_BKT_W'(cfg.sweep_addr);

  always_ff @(posedge clk) begin
    bypass_write <= last_write;
    bypass_pair      <= (bus.lookup_account == last_write.entry.account) &
        (bus.lookup_sym_key == last_write.entry.sym_key);
    bypass_bucket[0] <= bus.lookup_bucket0 == last_write.bucket;
    bypass_bucket[1] <= bus.lookup_bucket1 == last_write.bucket;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < PAIR_WAYS; w++) begin : g_way
      logic way_we;

      assign way_we = last_write.we & (last_write.bank == 1'(b)) & (last_write.way == 2'(w));

      pbr_ram_1r1w #(
          .DEPTH(PAIR_BUCKETS),
          .WIDTH(ENTRY_W)
      ) u_way (
          .clk  (clk),
          .we   (sweep_pair | way_we),
          .waddr(sweep_pair ? sweep_bucket : last_write.bucket),
          .wdata(sweep_pair ? ENTRY_W'(0) : last_write.entry),
          .re   (bus.lookup),
          .raddr(b == 0 ? bus.lookup_bucket0 : bus.lookup_bucket1),
          .rdata(rdata[b][w])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Tag compare at c5
  // ---------------------------------------------------------------------------
  view_t                            from_ram;
  wide_t                            ram_worst_long;
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ WIDE_W:0]                ram_worst_short;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                             hit_found;
  logic                             hit_bank;
  logic  [      1:0]                hit_way;
  wide_t                            hit_position;
  wide_t                            hit_open_buys;
  wide_t                            hit_open_sells;
  logic  [BANKS-1:0][PAIR_WAYS-1:0] ram_free;

  always_comb begin
    hit_found      = 1'b0;
    hit_bank       = 1'b0;
    hit_way        = '0;
    hit_position   = '0;
    hit_open_buys  = '0;
    hit_open_sells = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < PAIR_WAYS; w++) begin
        ram_free[b][w] = ~rdata[b][w].valid;
        if (rdata[b][w].valid && rdata[b][w].account == bus.tag_account &&
            rdata[b][w].sym_key == bus.tag_sym_key) begin
          hit_found      = 1'b1;
          hit_bank       = 1'(b);
          hit_way        = 2'(w);
          hit_position   = wide_t'(rdata[b][w].position);
          hit_open_buys  = wide_t'({1'b0, rdata[b][w].open_buys});
          hit_open_sells = wide_t'({1'b0, rdata[b][w].open_sells});
        end
      end
    end
  end

  // Worst cases on prefix adders, because they follow the tag compare. The
  // short side adds the inverted position, with the carry in entering
  // through a low bit set in both operands.
  pbr_prefix_adder #(
      .WIDTH(WIDE_W)
  ) u_ram_worst_long (
      .a  (hit_position),
      .b  (hit_open_buys),
      .sum(ram_worst_long)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W + 1)
  ) u_ram_worst_short (
      .a  ({hit_open_sells, 1'b1}),
      .b  ({~hit_position, 1'b1}),
      .sum(ram_worst_short)
  );

  always_comb begin
    from_ram.hit         = hit_found;
    from_ram.bank        = hit_bank;
    from_ram.way         = hit_way;
    from_ram.position    = POS_W'(hit_position);
    from_ram.open_buys   = POS_W'(hit_open_buys);
    from_ram.open_sells  = POS_W'(hit_open_sells);
    from_ram.worst_long  = ram_worst_long;
    from_ram.worst_short = ram_worst_short[WIDE_W:1];
    from_ram.free        = ram_free;
  end

  // ---------------------------------------------------------------------------
  // Forwarding, one write merged per stage
  // ---------------------------------------------------------------------------
  // The write that the RAM missed at c4 comes first
  view_t from_bypass;
  view_t seen        [FIRST+1:LAST];
  view_t view_q      [FIRST+2:LAST];

  assign from_bypass = merge(from_ram, bypass_pair, bypass_bucket, bypass_write);

  always_comb begin
    for (int s = FIRST + 1; s <= LAST; s++) begin
      seen[s] = merge((s == FIRST + 1) ? from_bypass : view_q[s], bus.same_pair[s],
                      bus.same_bucket[s], last_write);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 2; s <= LAST; s++) view_q[s] <= seen[s-1];
  end

  // ---------------------------------------------------------------------------
  // Checks and allocation at c8
  // ---------------------------------------------------------------------------
  view_t       view;
  logic        any_free;
  logic        free_bank;
  logic  [1:0] free_way;
  logic        allocate;

  assign view     = seen[LAST];
  assign any_free = |view.free;

  always_comb begin
    free_bank = 1'b0;
    free_way  = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      for (int w = PAIR_WAYS - 1; w >= 0; w--) begin
        if (view.free[b][w]) begin
          free_bank = 1'(b);
          free_way  = 2'(w);
        end
      end
    end
  end

  // Position compares run on both candidates and are kept apart, because
  // synthesis otherwise moves the forwarding select ahead of one shared
  // compare and puts the high-fanout match at the head of the commit path.
  // Each compare is the sign of bound - worst on a prefix adder, because
  // synthesis builds the plain compare as a ripple chain when it guesses
  // there is time to spare, and the commit then misses the clock.
  typedef logic [WIDE_W+1:0] difference_t;

  logic        use_last_pair;
  (* keep *)logic        long_over_stage;
  (* keep *)logic        long_over_last;
  (* keep *)logic        short_over_stage;
  (* keep *)logic        short_over_last;
  logic        long_over;
  logic        short_over;
  // Only the sign is read
  /* verilator lint_off UNUSEDSIGNAL */
  difference_t long_stage_difference;
  difference_t long_last_difference;
  difference_t short_stage_difference;
  difference_t short_last_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WIDE_W:0] extend(input wide_t value);
    return {value[WIDE_W-1], value};
  endfunction

  pbr_prefix_adder #(
      .WIDTH(WIDE_W + 2)
  ) u_long_over_stage (
      .a  ({extend(bus.long_bound), 1'b1}),
      .b  ({~extend(view_q[LAST].worst_long), 1'b1}),
      .sum(long_stage_difference)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W + 2)
  ) u_long_over_last (
      .a  ({extend(bus.long_bound), 1'b1}),
      .b  ({~extend(last_write.worst_long), 1'b1}),
      .sum(long_last_difference)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W + 2)
  ) u_short_over_stage (
      .a  ({extend(bus.short_bound), 1'b1}),
      .b  ({~extend(view_q[LAST].worst_short), 1'b1}),
      .sum(short_stage_difference)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W + 2)
  ) u_short_over_last (
      .a  ({extend(bus.short_bound), 1'b1}),
      .b  ({~extend(last_write.worst_short), 1'b1}),
      .sum(short_last_difference)
  );

  assign use_last_pair    = last_write.we & bus.same_pair[LAST];
  assign long_over_stage  = long_stage_difference[WIDE_W+1];
  assign long_over_last   = long_last_difference[WIDE_W+1];
  assign short_over_stage = short_stage_difference[WIDE_W+1];
  assign short_over_last  = short_last_difference[WIDE_W+1];
  assign long_over        = use_last_pair ? long_over_last : long_over_stage;
  assign short_over       = use_last_pair ? short_over_last : short_over_stage;
  assign bus.long_fail    = bus.check & bus.quantity_any & bus.op_buy & long_over;
  assign bus.short_fail   = bus.check & bus.quantity_any & ~bus.op_buy & short_over;
  assign bus.full         = bus.op_active & bus.need_pair & ~view.hit & ~any_free;
  assign allocate         = (bus.need_pair | bus.op_load) & ~view.hit & any_free;

  // ---------------------------------------------------------------------------
  // Entry after the op, with and without its commit
  // ---------------------------------------------------------------------------
  entry_t             changed;
  wide_t              changed_long;
  wide_t              changed_short;
  logic               changed_empty;
  logic               levels_commit_empty;
  entry_t             updated;
  wide_t              updated_long;
  wide_t              updated_short;

  // The sums follow the forwarding select in the commit cycle, so they run
  // on prefix adders. Synthesis builds the plain operator here as a ripple
  // chain, which misses the clock. Every sum is formed and the load select
  // comes after, to keep it off the adder inputs.
  wide_t              load_wide;
  wide_t              buys_wide;
  wide_t              sells_wide;
  wide_t              load_long;
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [ WIDE_W:0] load_short;
  /* verilator lint_on UNUSEDSIGNAL */
  wide_t              moved_long;
  wide_t              moved_short;
  logic   [POS_W-1:0] moved_position;
  logic   [POS_W-1:0] moved_buys;
  logic   [POS_W-1:0] moved_sells;

  assign load_wide  = wide_t'(bus.op_position);
  assign buys_wide  = wide_t'({1'b0, view.open_buys});
  assign sells_wide = wide_t'({1'b0, view.open_sells});

  pbr_prefix_adder #(
      .WIDTH(WIDE_W)
  ) u_load_long (
      .a  (load_wide),
      .b  (buys_wide),
      .sum(load_long)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W + 1)
  ) u_load_short (
      .a  ({sells_wide, 1'b1}),
      .b  ({~load_wide, 1'b1}),
      .sum(load_short)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W)
  ) u_moved_long (
      .a  (view.worst_long),
      .b  (bus.delta_long),
      .sum(moved_long)
  );

  pbr_prefix_adder #(
      .WIDTH(WIDE_W)
  ) u_moved_short (
      .a  (view.worst_short),
      .b  (bus.delta_short),
      .sum(moved_short)
  );

  pbr_prefix_adder #(
      .WIDTH(POS_W)
  ) u_moved_position (
      .a  (view.position),
      .b  (bus.delta_position),
      .sum(moved_position)
  );

  pbr_prefix_adder #(
      .WIDTH(POS_W)
  ) u_moved_buys (
      .a  (view.open_buys),
      .b  (bus.delta_buys),
      .sum(moved_buys)
  );

  pbr_prefix_adder #(
      .WIDTH(POS_W)
  ) u_moved_sells (
      .a  (view.open_sells),
      .b  (bus.delta_sells),
      .sum(moved_sells)
  );

  always_comb begin
    changed.valid   = 1'b1;
    changed.account = bus.op_account;
    changed.sym_key = bus.op_sym_key;
    if (bus.op_load) begin
      changed.position   = bus.op_position;
      changed.open_buys  = view.open_buys;
      changed.open_sells = view.open_sells;
      changed_long       = load_long;
      changed_short      = load_short[WIDE_W:1];
    end else begin
      changed.position   = moved_position;
      changed.open_buys  = moved_buys;
      changed.open_sells = moved_sells;
      changed_long       = moved_long;
      changed_short      = moved_short;
    end
  end

  assign changed_empty = (changed.position == '0) & (changed.open_buys == '0) &
      (changed.open_sells == '0);

  // An entry is freed at write-back once it is empty and no level counts a
  // live version. Without the commit only a hit is written back, unchanged,
  // and a live entry is never empty because the op that empties it frees it.
  always_comb begin
    if (bus.commit) begin
      updated       = changed;
      updated.valid = ~(changed_empty & levels_commit_empty);
      updated_long  = changed_long;
      updated_short = changed_short;
    end else begin
      updated.valid      = 1'b1;
      updated.account    = bus.op_account;
      updated.sym_key    = bus.op_sym_key;
      updated.position   = view.position;
      updated.open_buys  = view.open_buys;
      updated.open_sells = view.open_sells;
      updated_long       = view.worst_long;
      updated_short      = view.worst_short;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  always_comb begin
    pair_write.we          = bus.op_active & (view.hit | (allocate & bus.commit));
    pair_write.bank        = view.hit ? view.bank : free_bank;
    pair_write.way         = view.hit ? view.way : free_way;
    pair_write.bucket      = pair_write.bank ? bus.op_bucket1 : bus.op_bucket0;
    pair_write.entry       = updated;
    pair_write.worst_long  = updated_long;
    pair_write.worst_short = updated_short;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write.we <= 1'b0;
    end else begin
      last_write.we <= pair_write.we;
    end
  end

  always_ff @(posedge clk) begin
    last_write.bank        <= pair_write.bank;
    last_write.bucket      <= pair_write.bucket;
    last_write.way         <= pair_write.way;
    last_write.entry       <= pair_write.entry;
    last_write.worst_long  <= pair_write.worst_long;
    last_write.worst_short <= pair_write.worst_short;
  end

  assign bus.found      = view.hit;
  assign bus.position   = view.position;
  assign bus.open_buys  = view.open_buys;
  assign bus.open_sells = view.open_sells;
  assign bus.load_ok    = view.hit | any_free;

  // ---------------------------------------------------------------------------
  // Self-trade levels
  // ---------------------------------------------------------------------------
  if (STP_EN) begin : g_levels
    pbr_stp_levels u_levels (
        .clk             (clk),
        .rst_n           (rst_n),
        .sweep           (sweep_pair),
        .sweep_bucket    (sweep_bucket),
        .lookup_bucket0  (bus.lookup_bucket0),
        .lookup_bucket1  (bus.lookup_bucket1),
        .tag_valid       (bus.tag_valid),
        .tag_account     (bus.tag_account),
        .tag_sym_key     (bus.tag_sym_key),
        .found           (view_q[FIRST+2].hit),
        .found_bank      (view_q[FIRST+2].bank),
        .found_way       (view_q[FIRST+2].way),
        .three_match     (last_write.we & bus.same_pair[FIRST+2]),
        .two_match       (last_write.we & bus.same_pair[FIRST+3]),
        .check           (cost.check),
        .change          (cost.stp),
        .op_active       (bus.op_active),
        .op_account      (bus.op_account),
        .op_sym_key      (bus.op_sym_key),
        .writes_on_hold  (bus.op_active & view.hit),
        .writes_on_commit(bus.op_active & (view.hit | allocate)),
        .commit          (bus.commit),
        .stp_enable      (bus.stp_enable),
        .self_trade_fail (bus.self_trade_fail),
        .stp_level       (stp_level),
        .commit_empty    (levels_commit_empty),
        .write_we        (last_write.we),
        .write_bank      (last_write.bank),
        .write_way       (last_write.way),
        .write_bucket    (last_write.bucket)
    );
  end else begin : g_no_levels
    assign bus.self_trade_fail = 1'b0;
    assign stp_level           = '0;
    assign levels_commit_empty = 1'b1;
  end

endmodule
