// =============================================================================
// pbr_counter_bank.sv : decision and report event counters
// =============================================================================

module pbr_counter_bank
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Verdict tap and dropped reference updates
    input logic                      verdict_valid,
    input op_kind_e                  verdict_kind,
    input logic                      verdict_approve,
    input logic                      verdict_generated,
    input logic         [PORT_W-1:0] verdict_port,
    input check_map_t                verdict_fail,
    input rpt_outcome_e              verdict_outcome,
    input logic                      ref_dropped,

    // Register read
    input  logic [AXIL_ADDR_W-1:0] rd_addr,
    output logic                   rd_hit,
    output logic [AXIL_DATA_W-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Counter addresses
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PORT_BASE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REASON_BASE = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REPORT_BASE = 16'h0280;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_REF_DROPPED = 16'h0290;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_GEN_CANCELS = 16'h0294;

  localparam int unsigned N_REASONS = 32;
  localparam int unsigned N_OUTCOMES = 4;
  localparam int unsigned COUNT_W = 32;

  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------
  logic                  order_op;
  logic                  report_op;
  logic [   N_PORTS-1:0] approve_event;
  logic [   N_PORTS-1:0] reject_event;
  logic [ N_REASONS-1:0] reason_event;
  logic [N_OUTCOMES-1:0] outcome_event;
  logic                  dropped_event;
  logic                  generated_event;

  // A generated cancel belongs to no port and is counted on its own
  always_comb begin
    order_op = verdict_valid && !verdict_generated &&
        (verdict_kind inside {OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED});
    report_op = verdict_valid && (verdict_kind == OP_REPORT);
  end

  // Decode is registered so that each increment is a plain 32-bit add
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      approve_event <= '0;
      reject_event <= '0;
      reason_event <= '0;
      outcome_event <= '0;
      dropped_event <= 1'b0;
      generated_event <= 1'b0;
    end else begin
      approve_event <= '0;
      reject_event  <= '0;
      reason_event  <= '0;
      outcome_event <= '0;
      if (order_op && verdict_approve) begin
        approve_event[verdict_port] <= 1'b1;
      end
      if (order_op && !verdict_approve) begin
        reject_event[verdict_port]              <= 1'b1;
        reason_event[reason_code(verdict_fail)] <= 1'b1;
      end
      if (report_op) begin
        outcome_event[verdict_outcome] <= 1'b1;
      end
      dropped_event   <= ref_dropped;
      generated_event <= verdict_valid && verdict_generated && verdict_approve;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  count_t approve_count[N_PORTS];
  count_t reject_count[N_PORTS];
  count_t reason_count[N_REASONS];
  count_t outcome_count[N_OUTCOMES];
  count_t dropped_count;
  count_t generated_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < N_PORTS; p++) begin
        approve_count[p] <= '0;
        reject_count[p]  <= '0;
      end
      for (int r = 0; r < N_REASONS; r++) begin
        reason_count[r] <= '0;
      end
      for (int o = 0; o < N_OUTCOMES; o++) begin
        outcome_count[o] <= '0;
      end
      dropped_count   <= '0;
      generated_count <= '0;
    end else begin
      for (int p = 0; p < N_PORTS; p++) begin
        if (approve_event[p]) approve_count[p] <= approve_count[p] + 1'b1;
        if (reject_event[p]) reject_count[p] <= reject_count[p] + 1'b1;
      end
      for (int r = 0; r < N_REASONS; r++) begin
        if (reason_event[r]) reason_count[r] <= reason_count[r] + 1'b1;
      end
      for (int o = 0; o < N_OUTCOMES; o++) begin
        if (outcome_event[o]) outcome_count[o] <= outcome_count[o] + 1'b1;
      end
      if (dropped_event) dropped_count <= dropped_count + 1'b1;
      if (generated_event) generated_count <= generated_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  logic [AXIL_ADDR_W-1:0] port_offset;
  logic [AXIL_ADDR_W-1:0] reason_offset;
  logic [AXIL_ADDR_W-1:0] report_offset;

  always_comb begin
    port_offset   = rd_addr - ADDR_PORT_BASE;
    reason_offset = rd_addr - ADDR_REASON_BASE;
    report_offset = rd_addr - ADDR_REPORT_BASE;
    rd_hit        = 1'b0;
    rd_data       = '0;

    if (rd_addr >= ADDR_PORT_BASE && port_offset < AXIL_ADDR_W'(8 * N_PORTS)) begin
      rd_hit = 1'b1;
      for (int p = 0; p < N_PORTS; p++) begin
        if (port_offset[AXIL_ADDR_W-1:3] == (AXIL_ADDR_W - 3)'(p)) begin
          rd_data = port_offset[2] ? reject_count[p] : approve_count[p];
        end
      end
    end else if (rd_addr >= ADDR_REASON_BASE && reason_offset < AXIL_ADDR_W'(4 * N_REASONS)) begin
      rd_hit  = 1'b1;
      rd_data = reason_count[reason_offset[6:2]];
    end else if (rd_addr >= ADDR_REPORT_BASE && report_offset < AXIL_ADDR_W'(4 * N_OUTCOMES)) begin
      rd_hit  = 1'b1;
      rd_data = outcome_count[report_offset[3:2]];
    end else if (rd_addr[AXIL_ADDR_W-1:2] == ADDR_REF_DROPPED[AXIL_ADDR_W-1:2]) begin
      rd_hit  = 1'b1;
      rd_data = dropped_count;
    end else if (rd_addr[AXIL_ADDR_W-1:2] == ADDR_GEN_CANCELS[AXIL_ADDR_W-1:2]) begin
      rd_hit  = 1'b1;
      rd_data = generated_count;
    end
  end

endmodule
