// =============================================================================
// pbr_reference.sv : reference ingest, band bounds, reference and quote tables
// =============================================================================

module pbr_reference
  import pbr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] tod,

    // Reference stream
    input  logic             s_ref_tvalid,
    output logic             s_ref_tready,
    // Bits 63:57 and 55:52 of a record are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REF_W-1:0] s_ref_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             ref_dropped,

    // Invalidate, insert clear and init sweep
    input logic                 invalidate,
    input logic                 clear_quote,
    input logic [SYM_IDX_W-1:0] invalidate_index,
    input logic                 sweep,
    input logic [  SWEEP_W-1:0] sweep_addr,

    // Lookup, entry one cycle later
    input  logic                   lookup,
    input  logic   [SYM_IDX_W-1:0] lookup_index,
    output logic                   entry_valid,
    output logic   [  PRICE_W-1:0] entry_upper,
    output logic   [  PRICE_W-1:0] entry_lower,
    output logic   [   TIME_W-1:0] entry_time,
    output quote_t                 entry_quote
);

  // ---------------------------------------------------------------------------
  // Band constants
  // ---------------------------------------------------------------------------
  localparam int unsigned REF_PRICE_W = PRICE_W - 1;
  localparam int unsigned BPS_CLAMP_W = 14;
  localparam logic [BPS_CLAMP_W-1:0] BPS_MAX = BPS_CLAMP_W'(10000);
  localparam int unsigned SCALED_W = REF_PRICE_W + BPS_CLAMP_W;
  localparam int unsigned QUOTIENT_IN_W = SCALED_W - 4;

  // d = floor(floor(ref * bps / 16) / 625) = floor(ref * bps / 10000), and the
  // division by 625 is a multiply by RECIPROCAL = ceil(2^BAND_SHIFT / 625). With
  // excess e = 625 * RECIPROCAL - 2^BAND_SHIFT, x * RECIPROCAL / 2^BAND_SHIFT exceeds
  // x / 625 by x * e / (625 * 2^BAND_SHIFT), which stays below 1/625 while
  // x * e < 2^BAND_SHIFT, so the floor is exact. The check below refuses to
  // elaborate unless that holds for the largest x of the build.
  localparam int unsigned BAND_SHIFT = (PRICE_W == 64) ? 79 : 50;
  localparam int unsigned RECIPROCAL_W = (PRICE_W == 64) ? 70 : 41;
  localparam logic [127:0] RECIPROCAL_WIDE = (PRICE_W == 64) ? 128'h346d_c5d6_3886_594a_f5 :
      128'h1a3_6e2e_b1c5;
  localparam logic [RECIPROCAL_W-1:0] RECIPROCAL = RECIPROCAL_WIDE[RECIPROCAL_W-1:0];
  localparam int unsigned PRODUCT_W = BAND_SHIFT + REF_PRICE_W;

  localparam logic [255:0] X_MAX = ((((256'(1)) << REF_PRICE_W) - 1) * 10000) >> 4;
  localparam logic [255:0] SCALE = 256'(1) << BAND_SHIFT;
  localparam logic [255:0] RECIPROCAL_TIMES = 256'(RECIPROCAL_WIDE) * 625;
  localparam logic [255:0] EXCESS = RECIPROCAL_TIMES - SCALE;

  if (PRICE_W != 32 && PRICE_W != 64) begin : g_bad_width
    $error("reference band constants exist for PRICE_W of 32 and 64 only");
  end
  if (RECIPROCAL_TIMES < SCALE || RECIPROCAL_TIMES - 625 >= SCALE || X_MAX * EXCESS >= SCALE)
  begin : g_inexact
    $error("band reciprocal is not exact over the price range");
  end

  // ---------------------------------------------------------------------------
  // Input slots
  // ---------------------------------------------------------------------------
  // An invalidate must clear every last sale of its index that was accepted
  // in or before its cycle, and an insert clear every quote as well.
  // pbr_eb2 cannot drop a held record, so the two input slots are kept here,
  // where both can clear them. A quote carries its clamped bid in the price
  // field, which it never needs for bounds.
  typedef struct packed {
    logic [TIME_W-1:0]      accepted;
    logic                   drop;
    logic                   quote;
    logic [SYM_IDX_W-1:0]   index;
    logic [REF_PRICE_W-1:0] price;
    logic [BPS_CLAMP_W-1:0] bps;
    logic                   restricted;
    logic                   bid_valid;
  } slot_t;

  logic  [          31:0] raw_index;
  logic  [     BPS_W-1:0] raw_bps;
  logic  [          63:0] raw_price;
  logic  [REF_KIND_W-1:0] raw_kind;
  logic                   raw_last_sale;
  logic                   raw_quote;
  logic                   price_positive;
  logic                   price_in_range;
  slot_t                  incoming;
  slot_t                  head;
  slot_t                  spare;
  logic                   head_valid;
  logic                   spare_valid;
  logic                   accept;
  logic                   advance;
  logic                   pop;
  logic                   kill_incoming;
  logic                   kill_head;
  logic                   kill_spare;
  logic                   head_stays;
  logic                   spare_stays;
  logic                   incoming_stays;
  logic                   sweep_done;
  logic                   sweep_seen;

  // Nothing is accepted before the sweep has run once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_seen <= 1'b0;
      sweep_done <= 1'b0;
    end else begin
      if (sweep) sweep_seen <= 1'b1;
      if (sweep_seen && !sweep) sweep_done <= 1'b1;
    end
  end

  assign s_ref_tready = rst_n & sweep_done & ~spare_valid;
  assign accept = s_ref_tvalid & s_ref_tready;

  // The reference table's write port belongs to the sweep and to
  // invalidates in their cycle, so the whole ingest pipeline holds while
  // either is active. An insert clear always comes with an invalidate.
  assign advance = ~(sweep | invalidate);
  assign pop = head_valid & advance;

  // Decode and time stamp
  assign raw_index = s_ref_tdata[31:0];
  assign raw_bps = s_ref_tdata[47:32];
  assign raw_price = s_ref_tdata[127:64];
  assign raw_kind = s_ref_tdata[REF_KIND_LSB+:REF_KIND_W];
  assign raw_last_sale = (raw_kind == REF_KIND_LAST_SALE);
  assign raw_quote = (raw_kind == REF_KIND_QUOTE);
  assign price_positive = !raw_price[63] && (raw_price != '0);
  assign price_in_range = (raw_price[63:REF_PRICE_W] == '0);

  always_comb begin
    incoming.accepted = tod;
    incoming.drop = (raw_index >= N_SYMBOLS) || !(raw_quote
        || (raw_last_sale && price_positive && price_in_range));
    incoming.quote = raw_quote;
    incoming.index = SYM_IDX_W'(raw_index);
    incoming.price = REF_PRICE_W'(raw_price);
    incoming.bps = (raw_bps > BPS_W'(BPS_MAX)) ? BPS_MAX : BPS_CLAMP_W'(raw_bps);
    incoming.restricted = s_ref_tdata[REF_RESTRICT_BIT];
    incoming.bid_valid = price_positive;

    // A bid above the price range is kept as the largest price, so it still
    // blocks every short sale at or below it
    if (raw_quote) begin
      if (!price_positive) incoming.price = '0;
      else if (!price_in_range) incoming.price = '1;
    end
  end

  // Dropped records are kept to be counted. Only an insert clear kills quotes.
  // The invalidate inputs are passed as arguments, because a continuous
  // assignment does not wake on signals that a function reads directly.
  function automatic logic slot_killed(input logic kill, input logic kill_quotes,
                                       input logic [SYM_IDX_W-1:0] kill_index, input logic drop,
                                       input logic quote, input logic [SYM_IDX_W-1:0] index);
    return kill && !drop && (index == kill_index) && (kill_quotes || !quote);
  endfunction

  assign kill_incoming = slot_killed(
      invalidate, clear_quote, invalidate_index, incoming.drop, incoming.quote, incoming.index
  );
  assign kill_head = slot_killed(
      invalidate, clear_quote, invalidate_index, head.drop, head.quote, head.index
  );
  assign kill_spare = slot_killed(
      invalidate, clear_quote, invalidate_index, spare.drop, spare.quote, spare.index
  );

  assign head_stays = head_valid & ~pop & ~kill_head;
  assign spare_stays = spare_valid & ~kill_spare;
  assign incoming_stays = accept & ~kill_incoming;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (head_stays) begin
      spare_valid <= spare_stays | incoming_stays;
    end else begin
      head_valid  <= spare_stays | incoming_stays;
      spare_valid <= spare_stays & incoming_stays;
    end
  end

  always_ff @(posedge clk) begin
    if (head_stays) begin
      if (!spare_stays) spare <= incoming;
    end else begin
      head  <= spare_stays ? spare : incoming;
      spare <= incoming;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ref_dropped <= 1'b0;
    else ref_dropped <= pop & head.drop;
  end

  // ---------------------------------------------------------------------------
  // Band pipeline
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGES = 13;

  logic [       STAGES:1]                  stage_valid;
  logic [       STAGES:1]                  stage_kill;
  logic [       STAGES:1][  SYM_IDX_W-1:0] stage_index;
  logic [       STAGES:1][REF_PRICE_W-1:0] stage_price;
  logic [       STAGES:1][     TIME_W-1:0] stage_time;
  logic [BPS_CLAMP_W-1:0]                  bps_q;
  // The low bits fall below the division
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SCALED_W-1:0]                  scaled;
  logic [  PRODUCT_W-1:0]                  product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REF_PRICE_W-1:0]                  band;
  logic [    PRICE_W-1:0]                  upper_q;
  logic [REF_PRICE_W-1:0]                  lower_q;

  for (genvar s = 1; s <= STAGES; s++) begin : g_kill
    assign stage_kill[s] = invalidate && (stage_index[s] == invalidate_index);
  end

  // An invalidate holds the pipeline, so its kills land on the held stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-1:1], pop & ~head.drop & ~head.quote};
    end else begin
      stage_valid <= stage_valid & ~stage_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_index <= {stage_index[STAGES-1:1], head.index};
      stage_price <= {stage_price[STAGES-1:1], head.price};
      stage_time  <= {stage_time[STAGES-1:1], head.accepted};
      bps_q       <= head.bps;
    end
  end

  // x = ref * bps, stages 1 to 5
  pbr_mult_pipe #(
      .A_W       (REF_PRICE_W),
      .B_W       (BPS_CLAMP_W),
      .P_W       (SCALED_W),
      .SUM_STAGES(3)
  ) u_scale (
      .clk(clk),
      .en (advance),
      .a  (stage_price[1]),
      .b  (bps_q),
      .p  (scaled)
  );

  // x / 10000, stages 5 to 11
  pbr_mult_pipe #(
      .A_W       (QUOTIENT_IN_W),
      .B_W       (RECIPROCAL_W),
      .P_W       (PRODUCT_W),
      .SUM_STAGES(5),
      .BLOCK_W   (8)
  ) u_divide (
      .clk(clk),
      .en (advance),
      .a  (scaled[SCALED_W-1:4]),
      .b  (RECIPROCAL),
      .p  (product)
  );

  assign band = product[BAND_SHIFT+:REF_PRICE_W];

  // Bounds, stages 12 and 13, in two halves with the carries registered
  localparam int unsigned HALF_W = REF_PRICE_W / 2;

  logic [              HALF_W:0] upper_low_q;
  logic [              HALF_W:0] lower_low_q;
  logic [REF_PRICE_W-HALF_W-1:0] price_high_q;
  logic [REF_PRICE_W-HALF_W-1:0] band_high_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      upper_low_q  <= {1'b0, stage_price[STAGES-2][HALF_W-1:0]} + {1'b0, band[HALF_W-1:0]};
      lower_low_q  <= {1'b0, stage_price[STAGES-2][HALF_W-1:0]} - {1'b0, band[HALF_W-1:0]};
      price_high_q <= stage_price[STAGES-2][REF_PRICE_W-1:HALF_W];
      band_high_q  <= band[REF_PRICE_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      upper_q <= {
        (PRICE_W - HALF_W)'(price_high_q) + (PRICE_W - HALF_W)'(band_high_q)
            + (PRICE_W - HALF_W)'(upper_low_q[HALF_W]),
        upper_low_q[HALF_W-1:0]
      };
      lower_q <= {
        price_high_q - band_high_q - (REF_PRICE_W - HALF_W)'(lower_low_q[HALF_W]),
        lower_low_q[HALF_W-1:0]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Reference table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic [PRICE_W-1:0]     upper;
    logic [REF_PRICE_W-1:0] lower;
    logic [TIME_W-1:0]      written;
  } entry_t;

  logic                   write_enable;
  logic   [SYM_IDX_W-1:0] write_index;
  entry_t                 write_entry;
  entry_t                 read_entry;

  always_comb begin
    write_index = stage_index[STAGES];
    write_entry = '{valid: 1'b1, upper: upper_q, lower: lower_q, written: stage_time[STAGES]};
    if (sweep) begin
      write_enable = (32'(sweep_addr) < N_SYMBOLS);
      write_index  = sweep_addr[SYM_IDX_W-1:0];
      write_entry  = '0;
    end else if (invalidate) begin
      write_enable = 1'b1;
      write_index  = invalidate_index;
      write_entry  = '0;
    end else begin
      write_enable = stage_valid[STAGES];
    end
  end

  pbr_ram_1r1w #(
      .DEPTH(N_SYMBOLS),
      .WIDTH($bits(entry_t))
  ) u_table (
      .clk  (clk),
      .we   (write_enable),
      .waddr(write_index),
      .wdata(write_entry),
      .re   (lookup),
      .raddr(lookup_index),
      .rdata(read_entry)
  );

  assign entry_valid = read_entry.valid;
  assign entry_upper = read_entry.upper;
  assign entry_lower = PRICE_W'(read_entry.lower);
  assign entry_time  = read_entry.written;

  // ---------------------------------------------------------------------------
  // Quote write stage
  // ---------------------------------------------------------------------------
  // A quote is written one cycle after it leaves the head slot, so its time
  // of day is never later than the now of an op that reads it. The stage
  // holds while the sweep or an insert clear owns the quote table.
  logic                   quote_advance;
  logic                   quote_valid;
  logic                   kill_quote;
  logic   [SYM_IDX_W-1:0] quote_index;
  quote_t                 quote_word;

  assign quote_advance = ~(sweep | clear_quote);
  assign kill_quote = clear_quote && (quote_index == invalidate_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quote_valid <= 1'b0;
    end else if (quote_advance) begin
      quote_valid <= pop & ~head.drop & head.quote;
    end else begin
      quote_valid <= quote_valid & ~kill_quote;
    end
  end

  always_ff @(posedge clk) begin
    if (quote_advance) begin
      quote_index <= head.index;
      quote_word <= '{
          seen: 1'b1,
          restricted: head.restricted,
          bid_valid: head.bid_valid,
          bid: PRICE_W'(head.price),
          written: head.accepted
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Quote table
  // ---------------------------------------------------------------------------
  logic                   quote_we;
  logic   [SYM_IDX_W-1:0] quote_waddr;
  quote_t                 quote_wdata;

  always_comb begin
    quote_waddr = quote_index;
    quote_wdata = quote_word;
    if (sweep) begin
      quote_we    = (32'(sweep_addr) < N_SYMBOLS);
      quote_waddr = sweep_addr[SYM_IDX_W-1:0];
      quote_wdata = '0;
    end else if (clear_quote) begin
      quote_we    = 1'b1;
      quote_waddr = invalidate_index;
      quote_wdata = '0;
    end else begin
      quote_we = quote_valid;
    end
  end

  pbr_ram_1r1w #(
      .DEPTH(N_SYMBOLS),
      .WIDTH($bits(quote_t))
  ) u_quotes (
      .clk  (clk),
      .we   (quote_we),
      .waddr(quote_waddr),
      .wdata(quote_wdata),
      .re   (lookup),
      .raddr(lookup_index),
      .rdata(entry_quote)
  );

endmodule
