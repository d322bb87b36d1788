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
    input logic        in_valid,
    input op_t         in_op,
    input book_entry_t in_entry,

    // Order status at c5
    input order_flags_t status,

    // Results at c7
    output logic        out_valid,
    output cg_cost_t    cost,
    output check_map_t  book_fail,
    output book_entry_t next_entry,
    output logic        next_live,
    output logic        insert,
    output logic        remove,
    output logic        write
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned LO_W = QTY_W / 2;
  localparam int unsigned HI_W = QTY_W - LO_W;
  localparam int unsigned PART_LO_W = PRICE_W + LO_W;
  localparam int unsigned PART_HI_W = PRICE_W + HI_W;
  localparam int unsigned SUM_W = NOTIONAL_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [PART_HI_W-1:0] hi;
    logic [PART_LO_W-1:0] lo;
  } partial_t;

  // Half products at c4, summed at c5
  function automatic partial_t multiply(input logic [PRICE_W-1:0] price,
                                        input logic [QTY_W-1:0] qty);
    partial_t product;
    product.lo = PART_LO_W'(price) * PART_LO_W'(qty[LO_W-1:0]);
    product.hi = PART_HI_W'(price) * PART_HI_W'(qty[QTY_W-1:LO_W]);
    return product;
  endfunction

  function automatic sum_t widen(input partial_t product);
    return sum_t'(product.lo) + (sum_t'(product.hi) << LO_W);
  endfunction

  function automatic logic [NOTIONAL_W-1:0] clamp(input sum_t value);
    return value[SUM_W-1] ? '0 : value[NOTIONAL_W-1:0];
  endfunction

  // Only the kind and the fail bits decide
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fields_good(input op_t op);
    return (op.kind != OP_MALFORMED) && ((op.fail & (FIELD_MASK | 32'h1)) == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // c4: operands and partial products
  // ---------------------------------------------------------------------------
  logic                    s5_valid;
  op_t                     s5_op;
  book_entry_t             s5_entry;
  partial_t                s5_cur;
  partial_t                s5_pend;
  partial_t                s5_cur_fill;
  partial_t                s5_pend_fill;
  logic                    s5_fill_covers;
  logic                    s5_fill_below_pend;
  logic                    s5_qty_above_filled;
  logic        [QTY_W-1:0] s5_open_after;
  logic        [QTY_W-1:0] s5_pend_after;
  logic        [QTY_W-1:0] s5_new_pend_open;

  logic                    order_kind;
  logic                    replace_kind;

  assign order_kind   = (in_op.kind == OP_NEW) || (in_op.kind == OP_REPLACE);
  assign replace_kind = (in_op.kind == OP_REPLACE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_op    <= in_op;
    s5_entry <= in_entry;

    // Current version, or N_old of a replace
    s5_cur <= multiply(in_entry.price, in_entry.open);

    // Pending version, or price times filled of a replace
    if (replace_kind) begin
      s5_pend <= multiply(PRICE_W'(in_op.price), in_entry.filled);
    end else begin
      s5_pend <= multiply(in_entry.pend_price, in_entry.pend_open);
    end

    // Fill share of the current version, or the order notional
    if (order_kind) begin
      s5_cur_fill <= multiply(PRICE_W'(in_op.price), in_op.qty);
    end else begin
      s5_cur_fill <= multiply(in_entry.price, in_op.qty);
    end

    s5_pend_fill        <= multiply(in_entry.pend_price, in_op.qty);

    // Quantities
    s5_fill_covers      <= in_op.qty >= in_entry.open;
    s5_fill_below_pend  <= in_op.qty < in_entry.pend_open;
    s5_qty_above_filled <= in_op.qty > in_entry.filled;
    s5_open_after       <= in_entry.open - in_op.qty;
    s5_pend_after       <= (in_op.qty < in_entry.pend_open) ? in_entry.pend_open - in_op.qty : '0;
    s5_new_pend_open    <= (in_op.qty > in_entry.filled) ? in_op.qty - in_entry.filled : '0;
  end

  // ---------------------------------------------------------------------------
  // c5: products, differences and book decisions
  // ---------------------------------------------------------------------------
  // Products and the differences of versions are summed straight from the
  // half products, so no sum here has more than four terms.
  logic                          s6_valid;
  // Only the fields that c6 needs are read
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                           s6_op;
  /* verilator lint_on UNUSEDSIGNAL */
  book_entry_t                   s6_entry;
  order_flags_t                  s6_status;
  logic         [NOTIONAL_W-1:0] s6_cur;
  logic         [NOTIONAL_W-1:0] s6_pend;
  logic         [NOTIONAL_W-1:0] s6_order;
  logic         [NOTIONAL_W-1:0] s6_cur_after;
  logic         [NOTIONAL_W-1:0] s6_pend_after_n;
  logic         [NOTIONAL_W-1:0] s6_pend_fill;
  sum_t                          s6_cur_minus_pend;
  logic                          s6_fill_covers;
  logic                          s6_fill_below_pend;
  logic                          s6_qty_above_filled;
  logic                          s6_overfill;
  logic         [     QTY_W-1:0] s6_q_before;
  logic         [     QTY_W-1:0] s6_q_after;
  logic         [     QTY_W-1:0] s6_open_after;
  logic         [     QTY_W-1:0] s6_pend_after;
  logic         [     QTY_W-1:0] s6_new_pend_open;
  logic         [     QTY_W-1:0] s6_replace_dq;
  logic         [     QTY_W-1:0] s6_ack_release;
  logic         [     QTY_W-1:0] s6_reject_release;
  logic                          s6_good;
  logic                          s6_mismatch;
  logic                          s6_pending;
  check_map_t                    s6_fail;

  logic                          good5;
  logic                          mismatch5;
  logic                          pending5;
  logic         [     QTY_W-1:0] q_before5;
  logic         [     QTY_W-1:0] q_after5;
  check_map_t                    fail5;

  assign good5 = fields_good(s5_op);

  assign mismatch5 = (s5_entry.session != s5_op.session) || (s5_entry.account != s5_op.account) ||
      (s5_entry.sym_key != s5_op.sym_key) || (s5_entry.side != s5_op.side);

  assign pending5 = status.replace_pending || status.cancel_pending;

  assign q_before5 = (status.replace_pending && s5_entry.pend_open > s5_entry.open) ?
      s5_entry.pend_open : s5_entry.open;

  assign q_after5 = (status.replace_pending && s5_pend_after > s5_open_after) ?
      s5_pend_after : s5_open_after;

  // Book check bits
  always_comb begin
    fail5 = '0;
    if (s5_valid && good5) begin
      case (s5_op.kind)
        OP_NEW: begin
          fail5[CHK_DUPLICATE_ID] = status.live;
        end
        OP_CANCEL: begin
          fail5[CHK_UNKNOWN_ID] = !status.live;
          fail5[CHK_MISMATCH]   = status.live && mismatch5;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    s6_op <= s5_op;
    s6_entry <= s5_entry;
    s6_status <= status;
    s6_good <= good5;
    s6_fail <= fail5;

    s6_mismatch <= mismatch5;
    s6_pending <= pending5;

    s6_cur <= NOTIONAL_W'(widen(s5_cur));
    s6_pend <= NOTIONAL_W'(widen(s5_pend));
    s6_order <= NOTIONAL_W'(widen(s5_cur_fill));
    s6_cur_after <= NOTIONAL_W'(widen(s5_cur) - widen(s5_cur_fill));
    s6_pend_after_n <= NOTIONAL_W'(widen(s5_pend) - widen(s5_pend_fill));
    s6_pend_fill <= NOTIONAL_W'(widen(s5_pend_fill));
    s6_cur_minus_pend <= widen(s5_cur) - widen(s5_pend);

    s6_fill_covers <= s5_fill_covers;
    s6_fill_below_pend <= s5_fill_below_pend;
    s6_qty_above_filled <= s5_qty_above_filled;
    s6_overfill <= s5_op.qty > q_before5;
    s6_q_before <= q_before5;
    s6_q_after <= q_after5;
    s6_open_after <= s5_open_after;
    s6_pend_after <= s5_pend_after;
    s6_new_pend_open <= s5_new_pend_open;

    s6_replace_dq <= (s5_new_pend_open > s5_entry.open) ? s5_new_pend_open - s5_entry.open : '0;
    s6_ack_release <= (s5_entry.open > s5_entry.pend_open) ?
        s5_entry.open - s5_entry.pend_open : '0;
    s6_reject_release <= (s5_entry.pend_open > s5_entry.open) ?
        s5_entry.pend_open - s5_entry.open : '0;
  end

  // ---------------------------------------------------------------------------
  // c6: cost, release and next entry
  // ---------------------------------------------------------------------------
  logic        [NOTIONAL_W-1:0] reserved6;
  logic                         pend_larger6;
  logic                         pend_larger_after6;
  logic        [NOTIONAL_W-1:0] fill_release6;
  sum_t                         replace_cost6;
  logic                         live6;
  logic                         malformed6;
  logic                         applied6;
  logic                         remove6;
  logic                         insert6;
  logic                         write6;
  logic                         check6;
  cg_cost_t                     cost6;
  book_entry_t                  entry6;
  book_entry_t                  base6;

  assign live6 = s6_status.live;
  assign malformed6 = s6_op.fail[CHK_MALFORMED];

  // Reserved notional R before the report
  assign reserved6 = pend_larger6 ? s6_pend : s6_cur;

  // The fill release R - R' is one of four differences, picked by which
  // version is the larger before and after the fill
  assign pend_larger6 = s6_status.replace_pending && s6_cur_minus_pend[SUM_W-1];
  assign pend_larger_after6 = s6_status.replace_pending && s6_fill_below_pend &&
      (s6_pend_after_n > s6_cur_after);

  always_comb begin
    case ({
      pend_larger6, pend_larger_after6
    })
      2'b00:   fill_release6 = s6_order;
      2'b01:   fill_release6 = NOTIONAL_W'(s6_cur_minus_pend + sum_t'(s6_pend_fill));
      2'b10:   fill_release6 = NOTIONAL_W'(sum_t'(s6_order) - s6_cur_minus_pend);
      default: fill_release6 = s6_pend_fill;
    endcase
  end

  // Replace cost N_new - N_old, with N_new from price times (total - filled)
  assign replace_cost6 = sum_t'(s6_order) - sum_t'(s6_pend) - sum_t'(s6_cur);

  // Entry as read, with the forwarded flags and an idle pending version cleared
  always_comb begin
    base6                 = s6_entry;
    base6.replace_pending = s6_status.replace_pending;
    base6.cancel_pending  = s6_status.cancel_pending;
    if (!s6_status.replace_pending) begin
      base6.pend_price = '0;
      base6.pend_total = '0;
      base6.pend_open  = '0;
    end
  end

  assign check6 = s6_good && (s6_op.kind == OP_REPLACE) && live6 && !s6_mismatch && !s6_pending;

  always_comb begin
    cost6         = '0;
    cost6.seq     = s6_op.seq;
    cost6.outcome = RPT_OUT_APPLIED;
    entry6        = base6;
    applied6      = 1'b0;
    remove6       = 1'b0;
    insert6       = 1'b0;
    write6        = 1'b0;

    case (s6_op.kind)

      // New order
      OP_NEW: begin
        cost6.check     = s6_good;
        cost6.need_pair = s6_good;
        if (s6_good) begin
          cost6.cost = s6_order;
          cost6.dq   = POS_W'(s6_op.qty);
        end
        insert6         = s6_good && !live6;
        write6          = insert6;
        entry6          = '0;
        entry6.key.port = s6_op.port;
        entry6.key.coid = s6_op.coid;
        entry6.session  = s6_op.session;
        entry6.account  = s6_op.account;
        entry6.sym_key  = s6_op.sym_key;
        entry6.side     = s6_op.side;
        entry6.pair0    = s6_op.hash.pair0;
        entry6.pair1    = s6_op.hash.pair1;
        entry6.price    = PRICE_W'(s6_op.price);
        entry6.open     = s6_op.qty;
      end

      // Replace: cost on the growth over the current version
      OP_REPLACE: begin
        cost6.check = check6;
        if (check6) begin
          cost6.cost = (s6_qty_above_filled && !replace_cost6[SUM_W-1]) ?
              replace_cost6[NOTIONAL_W-1:0] : '0;
          cost6.dq = POS_W'(s6_replace_dq);
        end
        write6                 = check6;
        entry6.pend_price      = PRICE_W'(s6_op.price);
        entry6.pend_total      = s6_op.qty;
        entry6.pend_open       = s6_new_pend_open;
        entry6.replace_pending = 1'b1;
      end

      // Cancel
      OP_CANCEL: begin
        write6                = s6_good && live6 && !s6_mismatch;
        entry6.cancel_pending = 1'b1;
      end

      // Execution report
      OP_REPORT: begin
        case (s6_op.rpt)
          RPT_ACK_NEW: begin
            applied6 = live6;
          end
          RPT_FILL: begin
            applied6 = live6;
            remove6 = s6_fill_covers;
            cost6.position_delta = (s6_entry.side == SIDE_E_BUY) ?
                POS_W'(s6_op.qty) : -POS_W'(s6_op.qty);
            if (s6_fill_covers) begin
              cost6.release_notional = reserved6;
              cost6.release_buy      = POS_W'(s6_q_before);
            end else begin
              cost6.release_notional = fill_release6;
              cost6.release_buy      = POS_W'(s6_q_before - s6_q_after);
            end
            entry6.open      = s6_open_after;
            entry6.filled    = s6_entry.filled + s6_op.qty;
            entry6.pend_open = s6_pend_after;
          end
          RPT_ACK_REPLACE: begin
            applied6               = live6 && s6_status.replace_pending;
            remove6                = (s6_entry.pend_open == '0);
            cost6.release_notional = clamp(s6_cur_minus_pend);
            cost6.release_buy      = POS_W'(s6_ack_release);
            entry6.price           = s6_entry.pend_price;
            entry6.open            = s6_entry.pend_open;
            entry6.replace_pending = 1'b0;
          end
          RPT_REJECT_REPLACE: begin
            applied6               = live6 && s6_status.replace_pending;
            cost6.release_notional = clamp(-s6_cur_minus_pend);
            cost6.release_buy      = POS_W'(s6_reject_release);
            entry6.replace_pending = 1'b0;
          end
          RPT_REJECT_NEW, RPT_CANCEL_CONFIRM: begin
            applied6               = live6;
            remove6                = 1'b1;
            cost6.release_notional = reserved6;
            cost6.release_buy      = POS_W'(s6_q_before);
          end
          RPT_REJECT_CANCEL: begin
            applied6              = live6 && s6_status.cancel_pending;
            entry6.cancel_pending = 1'b0;
          end
          default: ;
        endcase

        // Quantity release goes to the order's side
        if (s6_entry.side != SIDE_E_BUY) begin
          cost6.release_sell = cost6.release_buy;
          cost6.release_buy  = '0;
        end

        if (malformed6) begin
          cost6.outcome = RPT_OUT_MALFORMED;
          applied6      = 1'b0;
        end else if (!applied6) begin
          cost6.outcome = RPT_OUT_UNMATCHED;
        end else if (s6_op.rpt == RPT_FILL && s6_overfill) begin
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
        write6              = applied6 && !remove6 && (s6_op.rpt != RPT_ACK_NEW);
      end

      default: ;
    endcase

    // An op that changes nothing forwards the entry as it found it
    if (!write6) begin
      entry6 = base6;
    end else if (!entry6.replace_pending) begin
      entry6.pend_price = '0;
      entry6.pend_total = '0;
      entry6.pend_open  = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // c7 results
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    cost       <= cost6;
    book_fail  <= s6_fail;
    next_entry <= entry6;
    next_live  <= remove6 ? 1'b0 : (insert6 ? 1'b1 : live6);
    insert     <= s6_valid && insert6;
    remove     <= s6_valid && remove6;
    write      <= s6_valid && write6;
  end

endmodule
