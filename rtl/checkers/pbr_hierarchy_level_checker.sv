// =============================================================================
// pbr_hierarchy_level_checker.sv : level table and forwarding assertions
// =============================================================================

module pbr_hierarchy_level_checker
  import pbr_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned INDEX_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sweep,
    input logic [   INDEX_W-1:0] sweep_index,
    input logic                  limit_we,
    input logic [   INDEX_W-1:0] limit_index,
    input logic [NOTIONAL_W-1:0] limit,
    input logic [NOTIONAL_W-1:0] cost,
    input logic                  check,
    input logic                  credit_any,
    input logic [NOTIONAL_W-1:0] delta,
    input logic                  credit_fail,
    input logic [NOTIONAL_W-1:0] reserved,
    input logic                  lookup4,
    input logic                  in_range4,
    input logic [   INDEX_W-1:0] index4,
    input logic                  active8,
    input logic                  in_range8,
    input logic [   INDEX_W-1:0] index8,
    input logic                  level_we,
    input logic [NOTIONAL_W-1:0] reserved_next,
    input logic                  limits_we,
    input logic [   INDEX_W-1:0] limits_waddr,
    input logic [NOTIONAL_W-1:0] limits_wdata,
    input logic                  state_we,
    input logic [   INDEX_W-1:0] state_waddr,
    input logic [NOTIONAL_W-1:0] state_wdata
);

  // ---------------------------------------------------------------------------
  // Shadow tables
  // ---------------------------------------------------------------------------
  // The shadow state takes each commit in its own cycle, so it holds what
  // every younger op must see. An entry is checked once the sweep has
  // cleared it.
  logic [NOTIONAL_W-1:0] shadow_reserved[DEPTH];
  logic [NOTIONAL_W-1:0] shadow_limit   [DEPTH];
  logic [     DEPTH-1:0] cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared <= '0;
    end else if (sweep) begin
      cleared[sweep_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep) begin
      shadow_reserved[sweep_index] <= '0;
      shadow_limit[sweep_index]    <= '0;
    end else begin
      if (level_we) shadow_reserved[index8] <= reserved_next;
      if (limit_we) shadow_limit[limit_index] <= limit;
    end
  end

  // ---------------------------------------------------------------------------
  // Limit seen at c4 and cost at c7, carried to c8
  // ---------------------------------------------------------------------------
  logic [NOTIONAL_W-1:0] limit_seen [5:8];
  logic                  limit_known[5:8];
  logic [NOTIONAL_W-1:0] cost8;

  always_ff @(posedge clk) begin
    limit_seen[5]  <= shadow_limit[index4];
    limit_known[5] <= lookup4 & in_range4 & cleared[index4];
    for (int s = 6; s <= 8; s++) begin
      limit_seen[s]  <= limit_seen[s-1];
      limit_known[s] <= limit_known[s-1];
    end
    cost8 <= cost;
  end

  logic                checked8;
  logic [NOTIONAL_W:0] total8;
  logic                expect_fail;

  assign checked8    = active8 & in_range8 & cleared[index8];
  assign total8      = {1'b0, shadow_reserved[index8]} + {1'b0, cost8};
  assign expect_fail = check & credit_any & (total8 > {1'b0, limit_seen[8]});

  // ---------------------------------------------------------------------------
  // Forwarding and credit check
  // ---------------------------------------------------------------------------
  // The c8 entry and the results compared with it are registered and checked
  // a cycle later, because Verilator copies every array that an assertion
  // reads at each clock edge
  logic                  forward_checked;
  logic                  credit_checked;
  logic [NOTIONAL_W-1:0] reserved_seen;
  logic [NOTIONAL_W-1:0] shadow_seen;
  logic                  credit_fail_seen;
  logic                  expect_fail_seen;

  always_ff @(posedge clk) begin
    forward_checked  <= rst_n && checked8;
    credit_checked   <= rst_n && checked8 && limit_known[8];
    reserved_seen    <= reserved;
    shadow_seen      <= shadow_reserved[index8];
    credit_fail_seen <= credit_fail;
    expect_fail_seen <= expect_fail;
  end

  // Every older commit in the window reaches the op in c8
  a_reserved_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_checked |-> reserved_seen == shadow_seen);

  a_reserved_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_we |-> reserved_next == reserved + delta);

  a_credit_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_checked |-> credit_fail_seen == expect_fail_seen);

  a_idle_passes :
  assert property (@(posedge clk) disable iff (!rst_n) !(active8 && in_range8) |-> !credit_fail);

  // ---------------------------------------------------------------------------
  // Table write rules
  // ---------------------------------------------------------------------------
  // The pipeline alone writes the state, one cycle after the commit
  a_state_writer :
  assert property (@(posedge clk) disable iff (!rst_n) state_we && !sweep |-> $past(level_we));

  a_state_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) state_we && !sweep |-> state_waddr == $past(
      index8
  ) && state_wdata == $past(
      reserved_next
  ));

  a_state_written :
  assert property (@(posedge clk) disable iff (!rst_n) level_we && !sweep |=> state_we);

  // Control alone writes the limits
  a_limits_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      limits_we && !sweep |-> limit_we && limits_waddr == limit_index && limits_wdata == limit);

  a_limits_not_piped :
  assert property (@(posedge clk) disable iff (!rst_n) limit_we |-> limits_we);

  // Sweep clears both tables
  a_sweep_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep |-> state_we && limits_we && state_wdata == '0 && limits_wdata == '0);

endmodule

bind pbr_hierarchy_level pbr_hierarchy_level_checker #(
    .DEPTH  (DEPTH),
    .INDEX_W(INDEX_W)
) u_pbr_hierarchy_level_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sweep        (sweep),
    .sweep_index  (sweep_index),
    .limit_we     (limit_we),
    .limit_index  (limit_index),
    .limit        (limit),
    .cost         (cost),
    .check        (check),
    .credit_any   (credit_any),
    .delta        (delta),
    .credit_fail  (credit_fail),
    .reserved     (reserved),
    .lookup4      (active[4]),
    .in_range4    (stage[4].in_range),
    .index4       (stage[4].index),
    .active8      (active[8]),
    .in_range8    (stage[8].in_range),
    .index8       (stage[8].index),
    .level_we     (level_we),
    .reserved_next(reserved_next),
    .limits_we    (limits_we),
    .limits_waddr (limits_waddr),
    .limits_wdata (limits_wdata),
    .state_we     (state_we),
    .state_waddr  (state_waddr),
    .state_wdata  (state_wdata)
);
