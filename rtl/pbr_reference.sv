// =============================================================================
// pbr_reference.sv : reference ingest, band bounds and reference table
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
    input  logic [REF_W-1:0] s_ref_tdata,
    output logic             ref_dropped,

    // Invalidate and init sweep
    input logic                 invalidate,
    input logic [SYM_IDX_W-1:0] invalidate_index,
    input logic                 sweep,
    input logic [  SWEEP_W-1:0] sweep_addr,

    // Lookup, entry one cycle later
    input  logic                 lookup,
    input  logic [SYM_IDX_W-1:0] lookup_index,
    output logic                 entry_valid,
    output logic [  PRICE_W-1:0] entry_upper,
    output logic [  PRICE_W-1:0] entry_lower,
    output logic [   TIME_W-1:0] entry_time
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
  // division by 625 is a multiply by RECIP = ceil(2^BAND_SHIFT / 625). With
  // excess e = 625 * RECIP - 2^BAND_SHIFT, x * RECIP / 2^BAND_SHIFT exceeds
  // x / 625 by x * e / (625 * 2^BAND_SHIFT), which stays below 1/625 while
  // x * e < 2^BAND_SHIFT, so the floor is exact. The check below refuses to
  // elaborate unless that holds for the largest x of the build.
  localparam int unsigned BAND_SHIFT = (PRICE_W == 64) ? 79 : 50;
  localparam int unsigned RECIP_W = (PRICE_W == 64) ? 70 : 41;
  localparam logic [127:0] RECIP_WIDE = (PRICE_W == 64) ? 128'h346d_c5d6_3886_594a_f5 :
      128'h1a3_6e2e_b1c5;
  localparam logic [RECIP_W-1:0] RECIP = RECIP_WIDE[RECIP_W-1:0];
  localparam int unsigned PRODUCT_W = BAND_SHIFT + REF_PRICE_W;

  localparam logic [255:0] X_MAX = ((((256'(1)) << REF_PRICE_W) - 1) * 10000) >> 4;
  localparam logic [255:0] SCALE = 256'(1) << BAND_SHIFT;
  localparam logic [255:0] RECIP_TIMES = 256'(RECIP_WIDE) * 625;
  localparam logic [255:0] EXCESS = RECIP_TIMES - SCALE;

  if (PRICE_W != 32 && PRICE_W != 64) begin : g_bad_width
    $error("reference band constants exist for PRICE_W of 32 and 64 only");
  end
  if (RECIP_TIMES < SCALE || RECIP_TIMES - 625 >= SCALE || X_MAX * EXCESS >= SCALE)
  begin : g_inexact
    $error("band reciprocal is not exact over the price range");
  end

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  logic             in_ready;
  logic             buffered_valid;
  // Bits 63:48 of a record are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REF_W-1:0] buffered;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             advance;
  logic             pop;
  logic             sweep_done;
  logic             sweep_seen;

  pbr_eb2 #(
      .T(logic [REF_W-1:0])
  ) u_in_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_ref_tvalid & sweep_done),
      .in_ready (in_ready),
      .in_data  (s_ref_tdata),
      .out_valid(buffered_valid),
      .out_ready(advance),
      .out_data (buffered)
  );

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

  assign s_ref_tready = in_ready & sweep_done;

  // The write port belongs to the sweep and to invalidates in their cycle, so
  // the whole ingest pipeline holds while either is active.
  assign advance      = ~(sweep | invalidate);
  assign pop          = buffered_valid & advance;

  // ---------------------------------------------------------------------------
  // Decode and drop
  // ---------------------------------------------------------------------------
  logic [     31:0] raw_index;
  logic [BPS_W-1:0] raw_bps;
  logic [     63:0] raw_price;
  logic             drop;

  assign raw_index = buffered[31:0];
  assign raw_bps = buffered[47:32];
  assign raw_price = buffered[127:64];
  assign drop = (raw_index >= N_SYMBOLS) || (raw_price == '0) || (raw_price[63:REF_PRICE_W] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) ref_dropped <= 1'b0;
    else ref_dropped <= pop & drop;
  end

  // ---------------------------------------------------------------------------
  // Band pipeline
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGES = 7;

  logic                   stage_valid[1:STAGES];
  logic [  SYM_IDX_W-1:0] stage_index[1:STAGES];
  logic [REF_PRICE_W-1:0] stage_price[1:STAGES];
  logic [BPS_CLAMP_W-1:0] bps_q;
  // The low bits fall below the division
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SCALED_W-1:0] scaled;
  logic [  PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REF_PRICE_W-1:0] band;
  logic [    PRICE_W-1:0] upper_q;
  logic [REF_PRICE_W-1:0] lower_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= STAGES; s++) stage_valid[s] <= 1'b0;
    end else if (advance) begin
      stage_valid[1] <= pop & ~drop;
      for (int s = 2; s <= STAGES; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_index[1] <= SYM_IDX_W'(raw_index);
      stage_price[1] <= REF_PRICE_W'(raw_price);
      bps_q          <= (raw_bps > BPS_W'(BPS_MAX)) ? BPS_MAX : BPS_CLAMP_W'(raw_bps);
      for (int s = 2; s <= STAGES; s++) begin
        stage_index[s] <= stage_index[s-1];
        stage_price[s] <= stage_price[s-1];
      end
    end
  end

  // x = ref * bps, stages 1 to 3
  pbr_mult_pipe #(
      .A_W(REF_PRICE_W),
      .B_W(BPS_CLAMP_W),
      .P_W(SCALED_W)
  ) u_scale (
      .clk(clk),
      .en (advance),
      .a  (stage_price[1]),
      .b  (bps_q),
      .p  (scaled)
  );

  // x / 10000, stages 3 to 6
  pbr_mult_pipe #(
      .A_W       (QUOTIENT_IN_W),
      .B_W       (RECIP_W),
      .P_W       (PRODUCT_W),
      .SUM_STAGES(2)
  ) u_divide (
      .clk(clk),
      .en (advance),
      .a  (scaled[SCALED_W-1:4]),
      .b  (RECIP),
      .p  (product)
  );

  assign band = product[BAND_SHIFT+:REF_PRICE_W];

  always_ff @(posedge clk) begin
    if (advance) begin
      upper_q <= PRICE_W'(stage_price[STAGES-1]) + PRICE_W'(band);
      lower_q <= stage_price[STAGES-1] - band;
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
    write_enable = 1'b0;
    write_index  = stage_index[STAGES];
    write_entry  = '{valid: 1'b1, upper: upper_q, lower: lower_q, written: tod};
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

endmodule
