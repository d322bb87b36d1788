// =============================================================================
// pbr_lifecycle.sv : order lifecycle arithmetic and book decisions
// =============================================================================

module pbr_lifecycle
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Op and order record at c4
    input logic         in_valid,
    input op_t          in_op,
    input book_entry_t  in_entry,
    // Without the level table the level indices have no load
    /* verilator lint_off UNUSEDSIGNAL */
    input book_levels_t in_levels,
    /* verilator lint_on UNUSEDSIGNAL */

    // Order status at c5
    input order_flags_t status,

    // Firm and trader chosen for the op at c5
    input logic [  FIRM_W-1:0] level_firm,
    input logic [TRADER_W-1:0] level_trader,

    // Results at c7
    output logic         out_valid,
    output cg_cost_t     cost,
    output check_map_t   book_fail,
    output book_entry_t  next_entry,
    output book_levels_t next_levels,
    output logic         next_live,
    output logic         insert,
    output logic         remove,
    output logic         write
);

  // ---------------------------------------------------------------------------
  // Widths and sum terms
  // ---------------------------------------------------------------------------
  localparam int unsigned SUM_W = NOTIONAL_W + 2;
  localparam int unsigned DIFF_W = QTY_W + 2;

  typedef logic [NOTIONAL_W-1:0] notional_t;
  typedef logic [SUM_W-1:0] wide_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // A product in carry-save form
  typedef struct packed {
    wide_t sum;
    wide_t carry;
  } redundant_t;

  // How a product enters a sum
  typedef enum logic [1:0] {
    TERM_NONE  = 2'b00,
    TERM_PLUS  = 2'b01,
    TERM_MINUS = 2'b10
  } term_e;

  // Negating a carry-save pair inverts both vectors and adds two
  function automatic redundant_t enter(input redundant_t product, input term_e term);
    redundant_t vectors;
    vectors = '0;
    if (term == TERM_PLUS) vectors = product;
    if (term == TERM_MINUS) vectors = ~product;
    return vectors;
  endfunction

  function automatic wide_t negations(input term_e first, input term_e second);
    return wide_t'({(first == TERM_MINUS), 1'b0}) + wide_t'({(second == TERM_MINUS), 1'b0});
  endfunction

  // Only the kind and the fail bits decide
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fields_good(input op_t op);
    return (op.kind != OP_MALFORMED) && ((op.fail & (FIELD_MASK | 32'h1)) == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // c4: op, order record and multiplier operands
  // ---------------------------------------------------------------------------
  // The record comes from the order array through its row select and the
  // forwarding multiplexer, so nothing but an operand pick follows it here.
  // Multiplier quantities are registered apart from the record, and zero
  // where the op needs no product, so that the compares in c5 do not share
  // drivers with the partial-product rows.
  logic                      new4;
  logic                      replace4;
  logic                      report4;
  logic                      fill4;

  logic                      stage5_valid;
  op_t                       stage5_op;
  book_entry_t               stage5_entry;
  logic        [  QTY_W-1:0] stage5_current_qty;
  logic        [  QTY_W-1:0] stage5_pending_qty;
  logic        [PRICE_W-1:0] stage5_share_price;
  logic        [  QTY_W-1:0] stage5_share_qty;
  logic        [PRICE_W-1:0] stage5_order_price;
  logic        [  QTY_W-1:0] stage5_order_qty;

  assign new4     = (in_op.kind == OP_NEW);
  assign replace4 = (in_op.kind == OP_REPLACE);
  assign report4  = (in_op.kind == OP_REPORT);
  assign fill4    = report4 && (in_op.rpt == RPT_FILL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage5_valid <= 1'b0;
    end else begin
      stage5_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage5_op          <= in_op;
    stage5_entry       <= in_entry;

    // Current version N_cur
    stage5_current_qty <= (replace4 || report4) ? in_entry.open : '0;

    // Pending version N_pend
    stage5_pending_qty <= report4 ? in_entry.pending_open : '0;

    // Shared: new price times filled, or the fill on the current version
    stage5_share_price <= replace4 ? PRICE_W'(in_op.price) : in_entry.price;
    stage5_share_qty   <= replace4 ? in_entry.filled : (fill4 ? in_op.qty : '0);

    // Order: order notional, or the fill on the pending version
    stage5_order_price <= (new4 || replace4) ? PRICE_W'(in_op.price) : in_entry.pending_price;
    stage5_order_qty   <= (new4 || replace4 || fill4) ? in_op.qty : '0;
  end

  // ---------------------------------------------------------------------------
  // c5: products, quantities and book decisions
  // ---------------------------------------------------------------------------
  redundant_t current_product5;
  redundant_t pending_product5;
  redundant_t share_product5;
  redundant_t order_product5;

  pbr_csa_mult #(
      .A_W  (PRICE_W),
      .B_W  (QTY_W),
      .OUT_W(SUM_W)
  ) u_current_mult (
      .a    (stage5_entry.price),
      .b    (stage5_current_qty),
      .sum  (current_product5.sum),
      .carry(current_product5.carry)
  );

  pbr_csa_mult #(
      .A_W  (PRICE_W),
      .B_W  (QTY_W),
      .OUT_W(SUM_W)
  ) u_pending_mult (
      .a    (stage5_entry.pending_price),
      .b    (stage5_pending_qty),
      .sum  (pending_product5.sum),
      .carry(pending_product5.carry)
  );

  pbr_csa_mult #(
      .A_W  (PRICE_W),
      .B_W  (QTY_W),
      .OUT_W(SUM_W)
  ) u_share_mult (
      .a    (stage5_share_price),
      .b    (stage5_share_qty),
      .sum  (share_product5.sum),
      .carry(share_product5.carry)
  );

  pbr_csa_mult #(
      .A_W  (PRICE_W),
      .B_W  (QTY_W),
      .OUT_W(SUM_W)
  ) u_order_mult (
      .a    (stage5_order_price),
      .b    (stage5_order_qty),
      .sum  (order_product5.sum),
      .carry(order_product5.carry)
  );

  // Quantities
  logic       good5;
  logic       mismatch5;
  logic       pending5;
  logic       pending_larger5;
  logic       fill_covers5;
  logic       fill_below_pending5;
  logic       pending_over_open5;
  diff_t      replace_growth5;
  check_map_t fail5;

  assign good5 = fields_good(stage5_op);

  // A generated cancel names its order by key alone, so it has no fields to
  // mismatch, and it fails on an order that is already cancel-pending
  logic generated5;

  assign generated5 = (stage5_op.kind == OP_CANCEL) && stage5_op.generated;

  assign mismatch5 = !generated5 && ((stage5_entry.session != stage5_op.session) ||
      (stage5_entry.account != stage5_op.account) || (stage5_entry.sym_key != stage5_op.sym_key) ||
      (stage5_entry.side != stage5_op.side));

  assign pending5 = status.replace_pending || status.cancel_pending;
  assign pending_larger5 = status.replace_pending && stage5_entry.pending_larger;

  assign fill_covers5 = stage5_op.qty >= stage5_entry.open;
  assign fill_below_pending5 = stage5_op.qty < stage5_entry.pending_open;
  assign pending_over_open5 = stage5_entry.pending_open > stage5_entry.open;

  // Growth of the open quantity by a replace, clamped at zero in c6
  assign replace_growth5 = diff_t'(stage5_op.qty) - diff_t'(stage5_entry.filled) - diff_t'(stage5_entry.open);

  // Book check bits
  always_comb begin
    fail5 = '0;
    if (stage5_valid && good5) begin
      case (stage5_op.kind)
        OP_NEW: begin
          fail5[CHK_DUPLICATE_ID] = status.live;
        end
        OP_CANCEL: begin
          fail5[CHK_UNKNOWN_ID] = !status.live;
          fail5[CHK_MISMATCH]   = status.live && mismatch5;
          fail5[CHK_PENDING]    = status.live && generated5 && status.cancel_pending;
        end
        OP_REPLACE: begin
          fail5[CHK_UNKNOWN_ID] = !status.live;
          fail5[CHK_MISMATCH]   = status.live && mismatch5;
          fail5[CHK_PENDING]    = status.live && pending5;
        end
        default: ;
      endcase
    end
  end

  // Release terms: R, a replace answer, or the fill release while the
  // current version stays the larger
  term_e release_current5;
  term_e release_pending5;
  term_e release_share5;

  always_comb begin
    release_current5 = TERM_NONE;
    release_pending5 = TERM_NONE;
    release_share5   = TERM_NONE;
    if (stage5_op.kind == OP_REPORT) begin
      case (stage5_op.rpt)
        RPT_FILL: begin
          if (!fill_covers5) begin
            release_share5 = TERM_PLUS;
            if (pending_larger5) begin
              release_current5 = TERM_MINUS;
              release_pending5 = TERM_PLUS;
            end
          end else if (pending_larger5) begin
            release_pending5 = TERM_PLUS;
          end else begin
            release_current5 = TERM_PLUS;
          end
        end
        RPT_REJECT_NEW, RPT_CANCEL_CONFIRM: begin
          if (pending_larger5) release_pending5 = TERM_PLUS;
          else release_current5 = TERM_PLUS;
        end
        RPT_ACK_REPLACE: begin
          if (!pending_larger5) begin
            release_current5 = TERM_PLUS;
            release_pending5 = TERM_MINUS;
          end
        end
        RPT_REJECT_REPLACE: begin
          if (pending_larger5) begin
            release_current5 = TERM_MINUS;
            release_pending5 = TERM_PLUS;
          end
        end
        default: ;
      endcase
    end
  end

  logic                        stage6_valid;
  // Only the fields that c6 needs are read
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                         stage6_op;
  /* verilator lint_on UNUSEDSIGNAL */
  book_entry_t                 stage6_entry;
  order_flags_t                stage6_status;
  redundant_t                  stage6_current_product;
  redundant_t                  stage6_pending_product;
  redundant_t                  stage6_share_product;
  redundant_t                  stage6_order_product;
  term_e                       stage6_release_current;
  term_e                       stage6_release_pending;
  term_e                       stage6_release_share;
  logic                        stage6_pending_larger;
  logic                        stage6_fill_covers;
  logic                        stage6_fill_below_pending;
  logic                        stage6_pending_over_open;
  logic                        stage6_qty_above_open;
  logic                        stage6_qty_above_pending;
  logic                        stage6_qty_above_filled;
  logic         [   QTY_W-1:0] stage6_open_after;
  logic         [   QTY_W-1:0] stage6_pending_after;
  logic         [   QTY_W-1:0] stage6_new_pending_open;
  diff_t                       stage6_replace_growth;
  logic         [   QTY_W-1:0] stage6_open_minus_pending;
  logic         [   QTY_W-1:0] stage6_pending_minus_open;
  logic         [   QTY_W-1:0] stage6_filled_after;
  logic         [   POS_W-1:0] stage6_position_delta;
  logic                        stage6_good;
  logic                        stage6_mismatch;
  logic                        stage6_pending;
  check_map_t                  stage6_fail;

  // Levels that a new order records
  logic         [  FIRM_W-1:0] stage6_firm;
  logic         [TRADER_W-1:0] stage6_trader;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage6_valid <= 1'b0;
    end else begin
      stage6_valid <= stage5_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage6_op <= stage5_op;
    stage6_entry <= stage5_entry;
    stage6_status <= status;
    stage6_good <= good5;
    stage6_fail <= fail5;
    stage6_mismatch <= mismatch5;
    stage6_pending <= pending5;
    stage6_firm <= level_firm;
    stage6_trader <= level_trader;

    // Products and the terms whose signs vary
    stage6_current_product <= current_product5;
    stage6_pending_product <= pending_product5;
    stage6_share_product <= share_product5;
    stage6_order_product <= order_product5;
    stage6_release_current <= release_current5;
    stage6_release_pending <= release_pending5;
    stage6_release_share <= release_share5;
    stage6_pending_larger <= pending_larger5;

    // Compares and differences, picked in c6
    stage6_fill_covers <= fill_covers5;
    stage6_fill_below_pending <= fill_below_pending5;
    stage6_pending_over_open <= pending_over_open5;
    stage6_qty_above_open <= stage5_op.qty > stage5_entry.open;
    stage6_qty_above_pending <= stage5_op.qty > stage5_entry.pending_open;
    stage6_qty_above_filled <= stage5_op.qty > stage5_entry.filled;
    stage6_open_after <= stage5_entry.open - stage5_op.qty;
    stage6_pending_after <= stage5_entry.pending_open - stage5_op.qty;
    stage6_new_pending_open <= stage5_op.qty - stage5_entry.filled;
    stage6_replace_growth <= replace_growth5;
    stage6_open_minus_pending <= stage5_entry.open - stage5_entry.pending_open;
    stage6_pending_minus_open <= stage5_entry.pending_open - stage5_entry.open;
    stage6_filled_after <= stage5_entry.filled + stage5_op.qty;
    stage6_position_delta   <= (stage5_entry.side == SIDE_E_BUY) ? POS_W'(stage5_op.qty) : -POS_W'(stage5_op.qty);
  end

  // ---------------------------------------------------------------------------
  // c6: sums, cost, release and next entry
  // ---------------------------------------------------------------------------
  // Each sum is one carry-save tree and one prefix adder, with every sign
  // fixed or chosen in c5. Only the replace clamp and the choice of fill
  // release wait for a sign here.
  localparam wide_t TWO_NEGATIONS = wide_t'(4);

  term_e                       swap_current6;
  term_e                       swap_pending6;
  redundant_t                  release_current6;
  redundant_t                  release_pending6;
  redundant_t                  release_share6;
  redundant_t                  swap_current_vectors6;
  redundant_t                  swap_pending_vectors6;
  logic       [6:0][SUM_W-1:0] cost_vectors6;
  logic       [6:0][SUM_W-1:0] release_vectors6;
  logic       [6:0][SUM_W-1:0] swap_vectors6;
  logic       [8:0][SUM_W-1:0] lead_vectors6;
  wide_t                       cost_sum6;
  wide_t                       cost_carry6;
  wide_t                       release_sum6;
  wide_t                       release_carry6;
  wide_t                       swap_sum6;
  wide_t                       swap_carry6;
  wide_t                       lead_sum6;
  wide_t                       lead_carry6;
  wide_t                       cost_total6;
  // A release is never negative, so the two top bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t                       release_total6;
  wide_t                       swap_total6;
  /* verilator lint_on UNUSEDSIGNAL */
  wide_t                       lead_total6;
  logic                        cost_negative6;
  logic                        pending_larger_after6;
  notional_t                   fill_release6;

  // Fill release when the pending version becomes the larger
  assign swap_current6 = stage6_pending_larger ? TERM_NONE : TERM_PLUS;
  assign swap_pending6 = stage6_pending_larger ? TERM_NONE : TERM_MINUS;

  assign release_current6 = enter(stage6_current_product, stage6_release_current);
  assign release_pending6 = enter(stage6_pending_product, stage6_release_pending);
  assign release_share6 = enter(stage6_share_product, stage6_release_share);
  assign swap_current_vectors6 = enter(stage6_current_product, swap_current6);
  assign swap_pending_vectors6 = enter(stage6_pending_product, swap_pending6);

  // Order notional, or N_new - N_old of a replace
  assign cost_vectors6 = {
    stage6_order_product.sum,
    stage6_order_product.carry,
    ~stage6_share_product.sum,
    ~stage6_share_product.carry,
    ~stage6_current_product.sum,
    ~stage6_current_product.carry,
    TWO_NEGATIONS
  };

  assign release_vectors6 = {
    release_current6.sum,
    release_current6.carry,
    release_pending6.sum,
    release_pending6.carry,
    release_share6.sum,
    release_share6.carry,
    negations(stage6_release_current, stage6_release_pending)
  };

  assign swap_vectors6 = {
    stage6_order_product.sum,
    stage6_order_product.carry,
    swap_current_vectors6.sum,
    swap_current_vectors6.carry,
    swap_pending_vectors6.sum,
    swap_pending_vectors6.carry,
    negations(swap_current6, swap_pending6)
  };

  // A' - B', the lead of the current version after the fill
  assign lead_vectors6 = {
    stage6_current_product.sum,
    stage6_current_product.carry,
    ~stage6_pending_product.sum,
    ~stage6_pending_product.carry,
    ~stage6_share_product.sum,
    ~stage6_share_product.carry,
    stage6_order_product.sum,
    stage6_order_product.carry,
    TWO_NEGATIONS
  };

  pbr_csa_tree #(
      .COUNT(7),
      .WIDTH(SUM_W)
  ) u_cost_tree (
      .operands(cost_vectors6),
      .sum     (cost_sum6),
      .carry   (cost_carry6)
  );

  pbr_csa_tree #(
      .COUNT(7),
      .WIDTH(SUM_W)
  ) u_release_tree (
      .operands(release_vectors6),
      .sum     (release_sum6),
      .carry   (release_carry6)
  );

  pbr_csa_tree #(
      .COUNT(7),
      .WIDTH(SUM_W)
  ) u_swap_tree (
      .operands(swap_vectors6),
      .sum     (swap_sum6),
      .carry   (swap_carry6)
  );

  pbr_csa_tree #(
      .COUNT(9),
      .WIDTH(SUM_W)
  ) u_lead_tree (
      .operands(lead_vectors6),
      .sum     (lead_sum6),
      .carry   (lead_carry6)
  );

  pbr_prefix_adder #(
      .WIDTH(SUM_W)
  ) u_cost_adder (
      .a  (cost_sum6),
      .b  (cost_carry6),
      .sum(cost_total6)
  );

  pbr_prefix_adder #(
      .WIDTH(SUM_W)
  ) u_release_adder (
      .a  (release_sum6),
      .b  (release_carry6),
      .sum(release_total6)
  );

  pbr_prefix_adder #(
      .WIDTH(SUM_W)
  ) u_swap_adder (
      .a  (swap_sum6),
      .b  (swap_carry6),
      .sum(swap_total6)
  );

  pbr_prefix_adder #(
      .WIDTH(SUM_W)
  ) u_lead_adder (
      .a  (lead_sum6),
      .b  (lead_carry6),
      .sum(lead_total6)
  );

  assign cost_negative6 = cost_total6[SUM_W-1];

  assign pending_larger_after6 = stage6_status.replace_pending && stage6_fill_below_pending &&
      lead_total6[SUM_W-1];

  assign fill_release6 = pending_larger_after6 ? swap_total6[NOTIONAL_W-1:0] :
      release_total6[NOTIONAL_W-1:0];

  // Quantities
  logic             pending_leads6;
  logic [QTY_W-1:0] quantity_before6;
  logic             overfill6;

  assign pending_leads6 = stage6_status.replace_pending && stage6_pending_over_open;
  assign quantity_before6 = pending_leads6 ? stage6_entry.pending_open : stage6_entry.open;
  assign overfill6 = pending_leads6 ? stage6_qty_above_pending : stage6_qty_above_open;

  logic        live6;
  logic        malformed6;
  logic        applied6;
  logic        remove6;
  logic        insert6;
  logic        write6;
  logic        check6;
  cg_cost_t    cost6;
  book_entry_t entry6;
  book_entry_t base6;

  assign live6 = stage6_status.live;
  assign malformed6 = stage6_op.fail[CHK_MALFORMED];

  // Entry as read, with the forwarded flags and an idle pending version cleared
  always_comb begin
    base6                 = stage6_entry;
    base6.replace_pending = stage6_status.replace_pending;
    base6.cancel_pending  = stage6_status.cancel_pending;
    if (!stage6_status.replace_pending) begin
      base6.pending_price  = '0;
      base6.pending_total  = '0;
      base6.pending_open   = '0;
      base6.pending_larger = 1'b0;
    end
  end

  assign check6 = stage6_good && (stage6_op.kind == OP_REPLACE) && live6 && !stage6_mismatch && !stage6_pending;

  always_comb begin
    cost6         = '0;
    cost6.seq     = stage6_op.seq;
    cost6.outcome = RPT_OUT_APPLIED;
    entry6        = base6;
    applied6      = 1'b0;
    remove6       = 1'b0;
    insert6       = 1'b0;
    write6        = 1'b0;

    case (stage6_op.kind)

      // New order
      OP_NEW: begin
        cost6.check     = stage6_good;
        cost6.need_pair = stage6_good;
        if (stage6_good) begin
          cost6.cost = cost_total6[NOTIONAL_W-1:0];
          cost6.dq   = POS_W'(stage6_op.qty);
        end
        insert6        = stage6_good && !live6;
        write6         = insert6;
        entry6         = '0;
        entry6.session = stage6_op.session;
        entry6.account = stage6_op.account;
        entry6.firm    = stage6_firm;
        entry6.trader  = stage6_trader;
        entry6.sym_key = stage6_op.sym_key;
        entry6.side    = stage6_op.side;
        entry6.pair0   = stage6_op.hash.pair0;
        entry6.pair1   = stage6_op.hash.pair1;
        entry6.price   = PRICE_W'(stage6_op.price);
        entry6.open    = stage6_op.qty;
      end

      // Replace: cost on the growth over the current version
      OP_REPLACE: begin
        cost6.check = check6;
        if (check6) begin
          cost6.cost = (stage6_qty_above_filled && !cost_negative6) ? cost_total6[NOTIONAL_W-1:0] : '0;
          cost6.dq   = stage6_replace_growth[DIFF_W-1] ? '0 : POS_W'(stage6_replace_growth[QTY_W-1:0]);
        end
        write6                 = check6;
        entry6.pending_price   = PRICE_W'(stage6_op.price);
        entry6.pending_total   = stage6_op.qty;
        entry6.pending_open    = stage6_qty_above_filled ? stage6_new_pending_open : '0;
        entry6.pending_larger  = stage6_qty_above_filled && !cost_negative6;
        entry6.replace_pending = 1'b1;
      end

      // Cancel
      OP_CANCEL: begin
        write6                = stage6_good && live6 && !stage6_mismatch;
        entry6.cancel_pending = 1'b1;
      end

      // Execution report
      OP_REPORT: begin
        case (stage6_op.rpt)
          RPT_ACK_NEW: begin
            applied6 = live6;
          end
          RPT_FILL: begin
            applied6 = live6;
            remove6 = stage6_fill_covers;
            cost6.position_delta = stage6_position_delta;
            if (stage6_fill_covers) begin
              cost6.release_notional = release_total6[NOTIONAL_W-1:0];
              cost6.release_buy      = POS_W'(quantity_before6);
            end else begin
              // Both versions drop by the fill and the larger stays open,
              // so Q drops by exactly the fill
              cost6.release_notional = fill_release6;
              cost6.release_buy      = POS_W'(stage6_op.qty);
            end
            entry6.open           = stage6_open_after;
            entry6.filled         = stage6_filled_after;
            entry6.pending_open   = stage6_fill_below_pending ? stage6_pending_after : '0;
            entry6.pending_larger = pending_larger_after6;
          end
          RPT_ACK_REPLACE: begin
            applied6 = live6 && stage6_status.replace_pending;
            remove6 = (stage6_entry.pending_open == '0);
            cost6.release_notional = release_total6[NOTIONAL_W-1:0];
            cost6.release_buy = stage6_pending_over_open ? '0 : POS_W'(stage6_open_minus_pending);
            entry6.price = stage6_entry.pending_price;
            entry6.open = stage6_entry.pending_open;
            entry6.replace_pending = 1'b0;
          end
          RPT_REJECT_REPLACE: begin
            applied6 = live6 && stage6_status.replace_pending;
            cost6.release_notional = release_total6[NOTIONAL_W-1:0];
            cost6.release_buy = stage6_pending_over_open ? POS_W'(stage6_pending_minus_open) : '0;
            entry6.replace_pending = 1'b0;
          end
          RPT_REJECT_NEW, RPT_CANCEL_CONFIRM: begin
            applied6               = live6;
            remove6                = 1'b1;
            cost6.release_notional = release_total6[NOTIONAL_W-1:0];
            cost6.release_buy      = POS_W'(quantity_before6);
          end
          RPT_REJECT_CANCEL: begin
            applied6              = live6 && stage6_status.cancel_pending;
            entry6.cancel_pending = 1'b0;
          end
          default: ;
        endcase

        // Quantity release goes to the order's side
        if (stage6_entry.side != SIDE_E_BUY) begin
          cost6.release_sell = cost6.release_buy;
          cost6.release_buy  = '0;
        end

        if (malformed6) begin
          cost6.outcome = RPT_OUT_MALFORMED;
          applied6      = 1'b0;
        end else if (!applied6) begin
          cost6.outcome = RPT_OUT_UNMATCHED;
        end else if (stage6_op.rpt == RPT_FILL && overfill6) begin
          cost6.outcome = RPT_OUT_OVERFILL;
        end

        if (!applied6) begin
          cost6.release_notional = '0;
          cost6.release_buy      = '0;
          cost6.release_sell     = '0;
          cost6.position_delta   = '0;
          remove6                = 1'b0;
        end
        cost6.release_valid = applied6;
        write6              = applied6 && !remove6 && (stage6_op.rpt != RPT_ACK_NEW);
      end

      default: ;
    endcase

    // An op that changes nothing forwards the entry as it found it
    if (!write6) begin
      entry6 = base6;
    end else if (!entry6.replace_pending) begin
      entry6.pending_price  = '0;
      entry6.pending_total  = '0;
      entry6.pending_open   = '0;
      entry6.pending_larger = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Self-trade level change
  // ---------------------------------------------------------------------------
  stp_change_t  stp6;
  book_levels_t levels6;
  cg_cost_t     cost_levels6;

  if (STP_EN) begin : g_stp
    book_levels_t stage5_levels;
    book_levels_t stage6_levels;
    book_levels_t base_levels6;
    side_e        side6;

    always_ff @(posedge clk) begin
      stage5_levels <= in_levels;
      stage6_levels <= stage5_levels;
    end

    // A report names the side of its order, and no side when it matches none
    assign side6 = (stage6_op.kind != OP_REPORT) ? stage6_op.side :
        ((!malformed6 && live6) ? stage6_entry.side : SIDE_E_BUY);

    always_comb begin
      base_levels6 = stage6_levels;
      if (!stage6_status.replace_pending) base_levels6.pending_level = '0;
    end

    // Removals are reported whether or not the op commits, because an
    // applied report always commits
    always_comb begin
      stp6 = '0;
      stp6.add = (stage6_op.kind == OP_NEW) || (stage6_op.kind == OP_REPLACE);
      stp6.sell = (side6 != SIDE_E_BUY);
      stp6.price = PRICE_W'(stage6_op.price);
      stp6.remove_current = applied6 && (remove6 || (stage6_op.rpt == RPT_ACK_REPLACE));
      stp6.remove_pending = applied6 && stage6_status.replace_pending &&
          (remove6 || (stage6_op.rpt == RPT_REJECT_REPLACE));
      if (stp6.remove_current) stp6.current_level = base_levels6.current_level;
      if (stp6.remove_pending) stp6.pending_level = base_levels6.pending_level;
    end

    // The level of an added version is filled in by the book at c8
    always_comb begin
      levels6 = base_levels6;
      if (insert6) begin
        levels6 = '0;
      end else if (write6 && stage6_op.kind == OP_REPORT) begin
        if (stage6_op.rpt == RPT_ACK_REPLACE) levels6.current_level = base_levels6.pending_level;
        if (!entry6.replace_pending) levels6.pending_level = '0;
      end
    end
  end else begin : g_no_stp
    assign stp6    = '0;
    assign levels6 = '0;
  end

  always_comb begin
    cost_levels6     = cost6;
    cost_levels6.stp = stp6;
  end

  // ---------------------------------------------------------------------------
  // c7 results
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage6_valid;
    end
  end

  always_ff @(posedge clk) begin
    cost        <= cost_levels6;
    book_fail   <= stage6_fail;
    next_entry  <= entry6;
    next_levels <= levels6;
    next_live   <= remove6 ? 1'b0 : (insert6 ? 1'b1 : live6);
    insert      <= stage6_valid && insert6;
    remove      <= stage6_valid && remove6;
    write       <= stage6_valid && write6;
  end

endmodule
