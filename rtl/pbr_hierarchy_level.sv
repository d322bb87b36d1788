// =============================================================================
// pbr_hierarchy_level.sv : reserved notional and credit limit of one level
// =============================================================================

module pbr_hierarchy_level
  import pbr_pkg::*;
#(
    parameter int unsigned DEPTH    = 16,
    parameter int unsigned INDEX_W  = 4,
    // Keep both tables in flops at every build, off the register-file macros
    parameter bit          IN_FLOPS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Init sweep
    input logic               sweep,
    input logic [INDEX_W-1:0] sweep_index,

    // Credit limit commit from control
    input logic                  limit_we,
    input logic [   INDEX_W-1:0] limit_index,
    input logic [NOTIONAL_W-1:0] limit,

    // Level of the op at c4
    input logic               lookup,
    input logic [INDEX_W-1:0] index,

    // Cost of the op at c7
    input logic [NOTIONAL_W-1:0] cost,

    // Check, change and commit of the op in c8
    input logic                  check,
    input logic                  credit_any,
    input logic [NOTIONAL_W-1:0] delta,
    input logic                  change,
    input logic                  commit,

    // Credit check and reserved notional seen by the op in c8
    output logic                  credit_fail,
    output logic [NOTIONAL_W-1:0] reserved
);

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  typedef struct packed {
    logic               in_range;
    logic [INDEX_W-1:0] index;
  } stage_t;

  stage_t stage_in;
  stage_t stage    [FIRST:LAST];
  logic   active   [FIRST:LAST];

  assign stage_in.in_range = 32'(index) < DEPTH;
  assign stage_in.index    = index;

  pbr_stage_pipe #(
      .T    (stage_t),
      .FIRST(FIRST),
      .LAST (LAST)
  ) u_stages (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(lookup),
      .in_data (stage_in),
      .valid   (active),
      .data    (stage)
  );

  // ---------------------------------------------------------------------------
  // Matches against the op in c8, used by each stage one cycle later
  // ---------------------------------------------------------------------------
  logic index_eq   [FIRST:LAST-1];
  logic index_match[FIRST+1:LAST];

  always_comb begin
    for (int s = FIRST; s < LAST; s++) begin
      index_eq[s] = active[s] & active[LAST] & (stage[s].index == stage[LAST].index);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) index_match[s] <= index_eq[s-1];
  end

  // ---------------------------------------------------------------------------
  // Table ports
  // ---------------------------------------------------------------------------
  logic                  read;
  logic                  level_we;
  logic                  last_we;
  logic [   INDEX_W-1:0] last_index;
  logic [NOTIONAL_W-1:0] last_reserved;

  logic                  limits_we;
  logic [   INDEX_W-1:0] limits_waddr;
  logic [NOTIONAL_W-1:0] limits_wdata;
  logic [NOTIONAL_W-1:0] limits_rdata;

  logic                  state_we;
  logic [   INDEX_W-1:0] state_waddr;
  logic [NOTIONAL_W-1:0] state_wdata;
  logic [NOTIONAL_W-1:0] state_rdata;

  assign read         = active[FIRST] & stage[FIRST].in_range;

  assign limits_we    = sweep | limit_we;
  assign limits_waddr = sweep ? sweep_index : limit_index;
  assign limits_wdata = sweep ? NOTIONAL_W'(0) : limit;

  // The state is written one cycle after the commit from the last-write
  // registers, to keep the commit off the write enable and data pins. The
  // range test drops the write of a random start state in the first reset
  // cycle, whose index can lie past a table that is not a power of two deep.
  assign state_we     = sweep | (last_we & (32'(last_index) < DEPTH));
  assign state_waddr  = sweep ? sweep_index : last_index;
  assign state_wdata  = sweep ? NOTIONAL_W'(0) : last_reserved;

  if (IN_FLOPS) begin : g_flops

    pbr_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (NOTIONAL_W),
        .MACROS(1'b0)
    ) u_limits (
        .clk  (clk),
        .we   (limits_we),
        .waddr(limits_waddr),
        .wdata(limits_wdata),
        .re   (read),
        .raddr(stage[FIRST].index),
        .rdata(limits_rdata)
    );

    pbr_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (NOTIONAL_W),
        .MACROS(1'b0)
    ) u_state (
        .clk  (clk),
        .we   (state_we),
        .waddr(state_waddr),
        .wdata(state_wdata),
        .re   (read),
        .raddr(stage[FIRST].index),
        .rdata(state_rdata)
    );

  end else begin : g_ram

    pbr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(NOTIONAL_W)
    ) u_limits (
        .clk  (clk),
        .we   (limits_we),
        .waddr(limits_waddr),
        .wdata(limits_wdata),
        .re   (read),
        .raddr(stage[FIRST].index),
        .rdata(limits_rdata)
    );

    pbr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(NOTIONAL_W)
    ) u_state (
        .clk  (clk),
        .we   (state_we),
        .waddr(state_waddr),
        .wdata(state_wdata),
        .re   (read),
        .raddr(stage[FIRST].index),
        .rdata(state_rdata)
    );

  end

  // ---------------------------------------------------------------------------
  // Credit bound at c7
  // ---------------------------------------------------------------------------
  logic [NOTIONAL_W-1:0] limit_q[FIRST+2:LAST-1];

  always_ff @(posedge clk) begin
    limit_q[FIRST+2] <= limits_rdata;
    limit_q[FIRST+3] <= limit_q[FIRST+2];
  end

  logic                  credit_under_q;
  logic [NOTIONAL_W-1:0] credit_bound_q;
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOTIONAL_W+1:0] credit_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  // Limit minus cost as limit + ~cost + 1, with the carry in through a low
  // bit set in both operands. The top bit flags a cost above the limit.
  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_credit_bound (
      .a  ({1'b0, limit_q[LAST-1], 1'b1}),
      .b  ({1'b1, ~cost, 1'b1}),
      .sum(credit_difference)
  );

  always_ff @(posedge clk) begin
    credit_under_q <= credit_difference[NOTIONAL_W+1];
    credit_bound_q <= credit_difference[NOTIONAL_W:1];
  end

  // ---------------------------------------------------------------------------
  // Reserved notional with forwarding from the last write
  // ---------------------------------------------------------------------------
  logic                  bypass_hit;
  logic [NOTIONAL_W-1:0] bypass_reserved;
  logic [NOTIONAL_W-1:0] reserved_seen   [FIRST+1:LAST-1];
  logic [NOTIONAL_W-1:0] reserved_q      [  FIRST+2:LAST];
  logic [NOTIONAL_W-1:0] reserved_next;

  // A read in the cycle of the late write returns the old word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_hit <= 1'b0;
    end else begin
      bypass_hit <= last_we & (stage[FIRST].index == last_index);
    end
  end

  always_ff @(posedge clk) begin
    bypass_reserved <= last_reserved;
  end

  // The late write is older than the last commit, so it is merged first
  always_comb begin
    for (int s = FIRST + 1; s <= LAST - 1; s++) begin
      if (s == FIRST + 1) begin
        reserved_seen[s] = bypass_hit ? bypass_reserved : state_rdata;
      end else begin
        reserved_seen[s] = reserved_q[s];
      end
      if (last_we && index_match[s]) reserved_seen[s] = last_reserved;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 2; s <= LAST; s++) reserved_q[s] <= reserved_seen[s-1];
  end

  // ---------------------------------------------------------------------------
  // Compare and advance at c8
  // ---------------------------------------------------------------------------
  // Both candidates are compared and advanced before the forwarding select
  logic                  use_last;
  (* keep *)logic                  over_stage;
  (* keep *)logic                  over_last;
  logic [NOTIONAL_W-1:0] stage_sum;
  logic [NOTIONAL_W-1:0] last_sum;
  // Only the sign is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOTIONAL_W+1:0] stage_difference;
  logic [NOTIONAL_W+1:0] last_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W)
  ) u_stage_sum (
      .a  (reserved_q[LAST]),
      .b  (delta),
      .sum(stage_sum)
  );

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W)
  ) u_last_sum (
      .a  (last_reserved),
      .b  (delta),
      .sum(last_sum)
  );

  // Each compare is the sign of bound - reserved on a prefix adder, as in the
  // exposure engine, to keep synthesis from building a ripple chain
  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_over_stage (
      .a  ({1'b0, credit_bound_q, 1'b1}),
      .b  ({1'b1, ~reserved_q[LAST], 1'b1}),
      .sum(stage_difference)
  );

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_over_last (
      .a  ({1'b0, credit_bound_q, 1'b1}),
      .b  ({1'b1, ~last_reserved, 1'b1}),
      .sum(last_difference)
  );

  assign use_last = last_we & index_match[LAST];
  assign over_stage = stage_difference[NOTIONAL_W+1];
  assign over_last = last_difference[NOTIONAL_W+1];
  assign reserved = use_last ? last_reserved : reserved_q[LAST];
  assign reserved_next = use_last ? last_sum : stage_sum;
  assign level_we = active[LAST] & stage[LAST].in_range & commit & change;

  // A level that the op does not name never fails
  assign credit_fail = active[LAST] & stage[LAST].in_range & check & credit_any &
      (credit_under_q | (use_last ? over_last : over_stage));

  // ---------------------------------------------------------------------------
  // Last-write registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_we <= 1'b0;
    end else begin
      last_we <= level_we;
    end
  end

  always_ff @(posedge clk) begin
    last_index    <= stage[LAST].index;
    last_reserved <= reserved_next;
  end

endmodule
