// =============================================================================
// pbr_static_check.sv : stateless checks, reference and band table
// =============================================================================

module pbr_static_check
  import pbr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] tod,

    // Ops from the issue channel at c2
    pbr_chan_if.tap issue,

    // Resolver result at c4
    pbr_chan_if.dst sym,

    // Static result at c8
    pbr_chan_if.src result,

    // Table commits and init sweep
           pbr_cfg_if.unit cfg,
    output logic           cfg_busy,

    // Kill registers and pin
    input logic                  kill_global,
    input logic [N_SESSIONS-1:0] kill_session,

    // Reference stream
    input  logic             s_ref_tvalid,
    output logic             s_ref_tready,
    input  logic [REF_W-1:0] s_ref_tdata,
    output logic             ref_dropped
);

  localparam int unsigned CLASSES = 16;
  localparam int unsigned TIME_HALF_W = TIME_W / 2;

  // ---------------------------------------------------------------------------
  // Table commits
  // ---------------------------------------------------------------------------
  logic commit_account_order;
  logic commit_symbol_attr;
  logic commit_tick;
  logic commit_lot;
  logic commit_stale;
  logic commit_invalidate;
  logic commit_symbol_clear;
  logic commit_account_kill;

  always_comb begin
    commit_account_order = 1'b0;
    commit_symbol_attr   = 1'b0;
    commit_tick          = 1'b0;
    commit_lot           = 1'b0;
    commit_stale         = 1'b0;
    commit_invalidate    = 1'b0;
    commit_symbol_clear  = 1'b0;
    commit_account_kill  = 1'b0;
    if (cfg.valid) begin
      case (cfg.table_id)
        CFG_ACCOUNT_ORDER:  commit_account_order = (cfg.index < N_ACCOUNTS);
        CFG_SYMBOL_ATTR:    commit_symbol_attr = (cfg.index < N_SYMBOLS);
        CFG_TICK_CLASS:     commit_tick = (cfg.index < CLASSES);
        CFG_LOT_CLASS:      commit_lot = (cfg.index < CLASSES);
        CFG_STALE_LIMIT:    commit_stale = (cfg.index == '0);
        CFG_REF_INVALIDATE: commit_invalidate = (cfg.index < N_SYMBOLS);
        CFG_ACCOUNT_KILL:   commit_account_kill = (cfg.index < N_ACCOUNTS);
        CFG_SYMBOL_CLEAR:   commit_symbol_clear = (cfg.index < N_SYMBOLS);
        default:            ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Account kill and stale limit
  // ---------------------------------------------------------------------------
  logic [N_ACCOUNTS-1:0] account_kill;
  logic [    TIME_W-1:0] stale_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      account_kill <= '0;
      stale_limit  <= '0;
    end else begin
      if (commit_account_kill) account_kill[ACCOUNT_W'(cfg.index)] <= cfg.data[0];
      if (commit_stale) stale_limit <= cfg.data[TIME_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Account order limits
  // ---------------------------------------------------------------------------
  // Written limits wider than the field saturate
  localparam int unsigned RAW_NOTIONAL_W = 96;

  cfg_account_order_t                 order_limit_written;
  cfg_account_order_t                 order_limit_read;
  logic                               order_limit_we;
  logic               [ACCOUNT_W-1:0] order_limit_waddr;
  cfg_account_order_t                 order_limit_wdata;
  logic               [         31:0] raw_max_qty;
  logic               [         95:0] raw_max_notional;

  assign raw_max_qty      = cfg.data[31:0];
  assign raw_max_notional = cfg.data[127:32];

  always_comb begin
    order_limit_written.max_qty = raw_max_qty[QTY_W-1:0];
    if (QTY_W < 32 && (raw_max_qty >> QTY_W) != '0) order_limit_written.max_qty = '1;
    order_limit_written.max_notional = raw_max_notional[NOTIONAL_W-1:0];
    if (NOTIONAL_W < RAW_NOTIONAL_W && (raw_max_notional >> NOTIONAL_W) != '0) begin
      order_limit_written.max_notional = '1;
    end
    order_limit_written.short_exempt = cfg.data[128];
  end

  always_comb begin
    if (cfg.sweep) begin
      order_limit_we    = (32'(cfg.sweep_addr) < N_ACCOUNTS);
      order_limit_waddr = cfg.sweep_addr[ACCOUNT_W-1:0];
      order_limit_wdata = '0;
    end else begin
      order_limit_we    = commit_account_order;
      order_limit_waddr = ACCOUNT_W'(cfg.index);
      order_limit_wdata = order_limit_written;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol attributes
  // ---------------------------------------------------------------------------
  // Sixteen symbols share one word, so the table fills 48 bits of each macro
  // word. Lookups use the read port every cycle, so a write changes its own
  // symbol through the write mask rather than by read-modify-write.
  localparam int unsigned ATTRIBUTE_W = $bits(cfg_symbol_attr_t);
  localparam int unsigned ATTRIBUTE_SLOTS = 16;
  localparam int unsigned ATTRIBUTE_SLOT_W = $clog2(ATTRIBUTE_SLOTS);
  localparam int unsigned ATTRIBUTE_WORDS = N_SYMBOLS / ATTRIBUTE_SLOTS;
  localparam int unsigned ATTRIBUTE_WORD_W = ATTRIBUTE_SLOTS * ATTRIBUTE_W;

  cfg_symbol_attr_t                        attribute_read;
  logic                                    attribute_we;
  logic             [       SYM_IDX_W-1:0] attribute_waddr;
  cfg_symbol_attr_t                        attribute_wdata;
  logic             [ATTRIBUTE_WORD_W-1:0] attribute_word_wmask;
  logic             [ATTRIBUTE_WORD_W-1:0] attribute_word_rdata;
  logic             [ATTRIBUTE_SLOT_W-1:0] attribute_slot_q;

  always_comb begin
    if (cfg.sweep) begin
      attribute_we    = (32'(cfg.sweep_addr) < N_SYMBOLS);
      attribute_waddr = cfg.sweep_addr[SYM_IDX_W-1:0];
      attribute_wdata = '0;
    end else begin
      attribute_we    = commit_symbol_attr;
      attribute_waddr = SYM_IDX_W'(cfg.index);
      attribute_wdata = cfg.data[$bits(cfg_symbol_attr_t)-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic                  order;
    logic                  cancel;
    logic                  malformed;
    logic [5:1]            field;
    logic                  short_sale;
    logic                  locate_flag;
    logic                  short_exempt;
    logic [PRICE_W-1:0]    price;
    logic [QTY_W-1:0]      qty;
    logic [TIME_W-1:0]     now;
    logic                  kill_global;
    logic                  kill_session;
    logic                  kill_account;
    logic                  max_quantity;
    logic [NOTIONAL_W-1:0] max_notional;
    logic                  hit;
    logic [SYM_IDX_W-1:0]  sym_idx;
    logic                  halted;
    logic                  restricted;
    logic                  locate_required;
    logic                  locate;
    logic                  reference_valid;
    logic [PRICE_W-1:0]    upper;
    logic [PRICE_W-1:0]    lower;
    logic [TIME_W-1:0]     written;
    logic                  no_reference;
    logic                  above_band;
    logic                  below_band;
    logic [TIME_HALF_W:0]  age_low;
    logic [TIME_W-1:0]     stale_limit;
    quote_t                quote;
    logic                  price_tested;
    logic                  bid_present;
    logic                  above_bid;
    logic [TIME_HALF_W:0]  bid_age_low;
  } stage_t;

  // Each stage reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  op_t         op;
  logic        issue_fire;
  logic        valid        [3:7];
  stage_t      stage        [3:7];
  stage_t      entry;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        result_valid;
  static_res_t result_data;

  assign op         = issue.data;
  assign issue_fire = issue.valid & issue.ready;
  assign sym.ready  = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 3; s <= 7; s++) valid[s] <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      valid[3] <= issue_fire;
      for (int s = 4; s <= 7; s++) valid[s] <= valid[s-1];
      result_valid <= valid[7];
    end
  end

  // ---------------------------------------------------------------------------
  // c2: fields, kill and account limit read
  // ---------------------------------------------------------------------------
  logic is_order_message;

  assign is_order_message = (op.kind == OP_NEW) || (op.kind == OP_REPLACE)
      || (op.kind == OP_CANCEL) || (op.kind == OP_MALFORMED);

  always_comb begin
    entry              = '0;
    entry.seq          = op.seq;
    entry.order        = (op.kind == OP_NEW) || (op.kind == OP_REPLACE);
    entry.cancel       = (op.kind == OP_CANCEL);
    entry.malformed    = (op.kind == OP_MALFORMED) || (is_order_message && op.fail[CHK_MALFORMED]);
    entry.field        = op.fail[5:1];
    entry.short_sale   = (op.side == SIDE_E_SHORT);
    entry.locate_flag  = op.locate;
    entry.short_exempt = op.short_exempt;
    entry.price        = op.price;
    entry.qty          = op.qty;
    entry.now          = op.now;
    entry.kill_global  = kill_global;
    entry.kill_session = (32'(op.session) < N_SESSIONS) && kill_session[op.session];
    entry.kill_account = (32'(op.account) < N_ACCOUNTS) && account_kill[op.account];
  end

  always_ff @(posedge clk) begin
    stage[3] <= entry;
  end

  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH($bits(cfg_account_order_t))
  ) u_order_limits (
      .clk  (clk),
      .we   (order_limit_we),
      .waddr(order_limit_waddr),
      .wdata(order_limit_wdata),
      .re   (issue_fire),
      .raddr(op.account),
      .rdata(order_limit_read)
  );

  // ---------------------------------------------------------------------------
  // c3: maximum quantity, notional from registered operands to c7
  // ---------------------------------------------------------------------------
  logic [PRICE_W+QTY_W-2:0] product;

  pbr_mult_pipe #(
      .A_W       (PRICE_W - 1),
      .B_W       (QTY_W),
      .P_W       (PRICE_W + QTY_W - 1),
      .SUM_STAGES(3)
  ) u_notional (
      .clk(clk),
      .en (1'b1),
      .a  (stage[3].price[PRICE_W-2:0]),
      .b  (stage[3].qty),
      .p  (product)
  );

  always_ff @(posedge clk) begin
    stage[4]              <= stage[3];
    stage[4].max_quantity <= (stage[3].qty > order_limit_read.max_qty);
    stage[4].max_notional <= order_limit_read.max_notional;
    stage[4].short_exempt <= stage[3].short_exempt && order_limit_read.short_exempt;
  end

  // ---------------------------------------------------------------------------
  // c4: symbol result, table reads, class checks start
  // ---------------------------------------------------------------------------
  // The sequence number is compared by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  sym_res_t sym_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     tick_fail;
  logic     lot_fail;
  logic     tick_busy;
  logic     lot_busy;

  assign sym_result = sym.data;

  always_ff @(posedge clk) begin
    stage[5] <= stage[4];
    stage[5].hit <= sym_result.hit;
    stage[5].sym_idx <= sym_result.sym_idx;
    stage[5].stale_limit <= stale_limit;
  end

  always_comb begin
    attribute_word_wmask = '0;
    attribute_word_wmask[attribute_waddr[ATTRIBUTE_SLOT_W-1:0]*ATTRIBUTE_W+:ATTRIBUTE_W] = '1;
  end

  pbr_ram_1r1w #(
      .DEPTH (ATTRIBUTE_WORDS),
      .MASKED(1'b1),
      .WIDTH (ATTRIBUTE_WORD_W)
  ) u_attributes (
      .clk  (clk),
      .we   (attribute_we),
      .waddr(attribute_waddr[SYM_IDX_W-1:ATTRIBUTE_SLOT_W]),
      .wdata({ATTRIBUTE_SLOTS{attribute_wdata}}),
      .wmask(attribute_word_wmask),
      .re   (valid[4]),
      .raddr(sym_result.sym_idx[SYM_IDX_W-1:ATTRIBUTE_SLOT_W]),
      .rdata(attribute_word_rdata)
  );

  always_ff @(posedge clk) begin
    if (valid[4]) attribute_slot_q <= sym_result.sym_idx[ATTRIBUTE_SLOT_W-1:0];
  end

  assign attribute_read = attribute_word_rdata[attribute_slot_q*ATTRIBUTE_W+:ATTRIBUTE_W];

  pbr_divisibility #(
      .W      (PRICE_W),
      .SIZE_W (64),
      .CLASSES(CLASSES),
      .CLASS_W(CLASS_W)
  ) u_tick (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(commit_tick),
      .write_class(CLASS_W'(cfg.index)),
      .write_size (cfg.data[63:0]),
      .busy       (tick_busy),
      .value      (stage[4].price),
      .value_class(sym_result.tick_class),
      .fail       (tick_fail)
  );

  pbr_divisibility #(
      .W      (QTY_W),
      .SIZE_W (32),
      .CLASSES(CLASSES),
      .CLASS_W(CLASS_W)
  ) u_lot (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(commit_lot),
      .write_class(CLASS_W'(cfg.index)),
      .write_size (cfg.data[31:0]),
      .busy       (lot_busy),
      .value      (stage[4].qty),
      .value_class(sym_result.lot_class),
      .fail       (lot_fail)
  );

  assign cfg_busy = tick_busy | lot_busy;

  // ---------------------------------------------------------------------------
  // Reference table
  // ---------------------------------------------------------------------------
  logic                 reference_valid;
  logic   [PRICE_W-1:0] upper;
  logic   [PRICE_W-1:0] lower;
  logic   [ TIME_W-1:0] written;
  quote_t               quote;

  pbr_reference u_reference (
      .clk             (clk),
      .rst_n           (rst_n),
      .tod             (tod),
      .s_ref_tvalid    (s_ref_tvalid),
      .s_ref_tready    (s_ref_tready),
      .s_ref_tdata     (s_ref_tdata),
      .ref_dropped     (ref_dropped),
      .invalidate      (commit_invalidate | commit_symbol_clear),
      .clear_quote     (commit_symbol_clear),
      .invalidate_index(SYM_IDX_W'(cfg.index)),
      .sweep           (cfg.sweep),
      .sweep_addr      (cfg.sweep_addr),
      .lookup          (valid[4]),
      .lookup_index    (sym_result.sym_idx),
      .entry_valid     (reference_valid),
      .entry_upper     (upper),
      .entry_lower     (lower),
      .entry_time      (written),
      .entry_quote     (quote)
  );

  // ---------------------------------------------------------------------------
  // c5: table words
  // ---------------------------------------------------------------------------
  // The reference read comes through the row multiplexer of the tiled
  // register files, so it is registered before any compare.
  always_ff @(posedge clk) begin
    stage[6]                 <= stage[5];
    stage[6].halted          <= attribute_read.halted;
    stage[6].restricted      <= attribute_read.restricted;
    stage[6].locate_required <= attribute_read.locate_required;
    stage[6].reference_valid <= reference_valid;
    stage[6].upper           <= upper;
    stage[6].lower           <= lower;
    stage[6].written         <= written;
    stage[6].quote           <= quote;
  end

  // ---------------------------------------------------------------------------
  // c6: locate, band, bid and ages
  // ---------------------------------------------------------------------------
  // A cleared quote word reads as restricted with no usable bid
  always_ff @(posedge clk) begin
    stage[7] <= stage[6];
    stage[7].locate <= stage[6].short_sale && stage[6].locate_required && !stage[6].locate_flag;
    stage[7].no_reference <= !stage[6].reference_valid;
    stage[7].above_band <= (stage[6].price > stage[6].upper);
    stage[7].below_band <= (stage[6].price < stage[6].lower);
    stage[7].age_low <= {1'b0, stage[6].now[TIME_HALF_W-1:0]}
        - {1'b0, stage[6].written[TIME_HALF_W-1:0]};
    stage[7].price_tested <= stage[6].short_sale && !stage[6].short_exempt
        && (!stage[6].quote.seen || stage[6].quote.restricted);
    stage[7].bid_present <= stage[6].quote.seen && stage[6].quote.bid_valid;
    stage[7].above_bid <= (stage[6].price > stage[6].quote.bid);
    stage[7].bid_age_low <= {1'b0, stage[6].now[TIME_HALF_W-1:0]}
        - {1'b0, stage[6].quote.written[TIME_HALF_W-1:0]};
  end

  // ---------------------------------------------------------------------------
  // c7: staleness, bid age, notional and bitmap with skipped checks
  // ---------------------------------------------------------------------------
  check_map_t                  fail;
  short_map_t                  short_fail;
  logic       [    TIME_W-1:0] age;
  logic                        stale;
  logic       [    TIME_W-1:0] bid_age;
  logic                        bid_usable;
  short_map_t                  short_parts;
  logic                        over_notional;
  logic       [NOTIONAL_W-1:0] notional;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                      last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last = stage[7];

  // Both age subtracts are split over c6 and c7 with the borrow registered.
  // The low half and its borrow come from c6, the high halves from c7.
  function automatic logic [TIME_W-1:0] split_age(input logic [TIME_W-TIME_HALF_W-1:0] now_high,
                                                  input logic [TIME_W-TIME_HALF_W-1:0] written_high,
                                                  input logic [TIME_HALF_W:0] low);
    return {
      now_high - written_high - (TIME_W - TIME_HALF_W)'(low[TIME_HALF_W]), low[TIME_HALF_W-1:0]
    };
  endfunction

  assign age = split_age(
      last.now[TIME_W-1:TIME_HALF_W], last.written[TIME_W-1:TIME_HALF_W], last.age_low
  );
  assign stale = (age > last.stale_limit);

  // Short-sale parts
  assign bid_age = split_age(
      last.now[TIME_W-1:TIME_HALF_W], last.quote.written[TIME_W-1:TIME_HALF_W], last.bid_age_low
  );
  assign bid_usable = last.bid_present && (bid_age <= last.stale_limit);

  always_comb begin
    short_parts               = '0;
    short_parts[SHORT_LOCATE] = last.locate;
    short_parts[SHORT_AT_BID] = last.price_tested && bid_usable && !last.above_bid;
    short_parts[SHORT_NO_BID] = last.price_tested && !bid_usable;
  end

  // Limit minus notional on a prefix adder, with the carry in through a low
  // bit set in both operands. The sign bit flags a notional above the limit.
  // Synthesis built the plain compare as a ripple chain from the product
  // register, which was the slowest path of the unit.
  // Only the sign is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOTIONAL_W+1:0] notional_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_notional_bound (
      .a  ({1'b0, last.max_notional, 1'b1}),
      .b  ({1'b1, ~NOTIONAL_W'(product), 1'b1}),
      .sum(notional_difference)
  );

  assign over_notional = notional_difference[NOTIONAL_W+1];
  assign notional = (last.order && !last.price[PRICE_W-1]) ? NOTIONAL_W'(product) : '0;

  always_comb begin
    fail       = '0;
    short_fail = '0;
    if (last.malformed) begin
      fail[CHK_MALFORMED] = 1'b1;
    end else if (last.cancel) begin
      fail[CHK_BAD_SIDE:CHK_BAD_SESSION] = last.field[3:1];
    end else if (last.order) begin
      if (last.field != '0) begin
        fail[CHK_BAD_PRICE:CHK_BAD_SESSION] = last.field;
      end else begin
        fail[CHK_KILL_GLOBAL]    = last.kill_global;
        fail[CHK_KILL_SESSION]   = last.kill_session;
        fail[CHK_KILL_ACCOUNT]   = last.kill_account;
        fail[CHK_UNKNOWN_SYMBOL] = !last.hit;
        if (last.hit) begin
          fail[CHK_HALTED]       = last.halted;
          fail[CHK_RESTRICTED]   = last.restricted;
          short_fail             = short_parts;
          fail[CHK_SHORT_SALE]   = (short_parts != '0);
          fail[CHK_NO_REFERENCE] = last.no_reference;
          if (!last.no_reference) begin
            fail[CHK_STALE]      = stale;
            fail[CHK_ABOVE_BAND] = last.above_band;
            fail[CHK_BELOW_BAND] = last.below_band;
          end
          fail[CHK_TICK] = tick_fail;
          fail[CHK_LOT]  = lot_fail;
        end
        fail[CHK_MAX_QUANTITY] = last.max_quantity;
        fail[CHK_MAX_NOTIONAL] = over_notional;
      end
    end
  end

  always_ff @(posedge clk) begin
    result_data.seq        <= last.seq;
    result_data.fail       <= fail;
    result_data.short_fail <= short_fail;
    result_data.notional   <= notional;
    result_data.sym_idx    <= last.sym_idx;
  end

  assign result.valid = result_valid;
  assign result.data  = result_data;

endmodule
