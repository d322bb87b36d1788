// =============================================================================
// pbr_symbol_resolver.sv : cuckoo symbol lookup and background inserter
// =============================================================================

// The formatter does not converge on interface ports, so the list is kept by hand
// verilog_format: off
module pbr_symbol_resolver
  import pbr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,

    // Ops from the issue channel, lookup at c2
    pbr_chan_if.tap              issue,

    // Result at c4
    pbr_chan_if.src              result,

    // Insert, delete and class commands from control
    pbr_chan_if.dst              cmd,
    output sym_status_e          status,

    // Index clear by control before an insert writes
    output logic                 clear_valid,
    output logic [SYM_IDX_W-1:0] clear_index,
    input  logic                 clear_done,

    // Init sweep
    pbr_cfg_if.unit              cfg
);
// verilog_format: on

  import pbr_symbol_pkg::*;

  logic                              issue_fire;
  logic                              issue_lookup;

  // c3 stage
  logic                              c3_valid;
  logic                              c3_lookup;
  logic       [           SEQ_W-1:0] c3_seq;
  logic       [           KEY_W-1:0] c3_key;
  sym_entry_t                        way_rdata            [2];
  logic       [                 1:0] way_match;
  logic                              stash_hit;
  logic       [       SYM_IDX_W-1:0] stash_idx;
  logic       [         CLASS_W-1:0] stash_tick;
  logic       [         CLASS_W-1:0] stash_lot;
  sym_res_t                          c3_result;

  // c4 stage
  logic                              c4_valid;
  sym_res_t                          c4_result;

  // Inserter to ways and stash
  logic       [                 1:0] way_we;
  logic       [       SYM_WAY_W-1:0] way_waddr;
  sym_entry_t                        way_wdata;
  logic       [           KEY_W-1:0] stash_find_key;
  logic                              stash_find_hit;
  logic       [STASH_POSITION_W-1:0] stash_find_position;
  logic       [STASH_POSITION_W-1:0] stash_read_position;
  sym_entry_t                        stash_read_entry;
  logic       [     STASH_DEPTH-1:0] stash_occupied;
  logic                              stash_we;
  logic       [STASH_POSITION_W-1:0] stash_write_position;
  sym_entry_t                        stash_wdata;

  // Own copy of the init sweep
  logic                              sweep;
  logic       [         SWEEP_W-1:0] sweep_addr;

  // ---------------------------------------------------------------------------
  // Init sweep
  // ---------------------------------------------------------------------------
  // The sweep is registered here and clears the tables one cycle behind
  // control. Taken straight from control, it reached the owner flops through
  // one unbuffered net across the unit border, the slowest path of the layout
  // build before placement. The last write lands in the cycle in which
  // init_done rises, and the earliest lookup reads the ways two cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep <= 1'b0;
    end else begin
      sweep <= cfg.sweep;
    end
  end

  always_ff @(posedge clk) begin
    sweep_addr <= cfg.sweep_addr;
  end

  // ---------------------------------------------------------------------------
  // c2: way reads
  // ---------------------------------------------------------------------------
  assign issue_fire = issue.valid && issue.ready;
  assign issue_lookup = (issue.data.kind == OP_NEW) || (issue.data.kind == OP_CANCEL) ||
                        (issue.data.kind == OP_REPLACE);

  pbr_ram_1r1w #(
      .DEPTH(N_SYMBOLS),
      .WIDTH($bits(sym_entry_t))
  ) u_way0 (
      .clk  (clk),
      .we   (way_we[0]),
      .waddr(way_waddr),
      .wdata(way_wdata),
      .re   (issue_fire && issue_lookup),
      .raddr(issue.data.hash.sym0),
      .rdata(way_rdata[0])
  );

  pbr_ram_1r1w #(
      .DEPTH(N_SYMBOLS),
      .WIDTH($bits(sym_entry_t))
  ) u_way1 (
      .clk  (clk),
      .we   (way_we[1]),
      .waddr(way_waddr),
      .wdata(way_wdata),
      .re   (issue_fire && issue_lookup),
      .raddr(issue.data.hash.sym1),
      .rdata(way_rdata[1])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= issue_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      c3_lookup <= issue_lookup;
      c3_seq    <= issue.data.seq;
      c3_key    <= issue.data.sym_key;
    end
  end

  // ---------------------------------------------------------------------------
  // c3: way and stash compare
  // ---------------------------------------------------------------------------
  // The stash is compared with its contents in c3, one cycle after the way
  // read. The inserter clears a stash entry only in the cycle after its way
  // write, so a key leaving the stash is seen in one place or the other.
  pbr_symbol_stash u_stash (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep         (sweep),
      .lookup_key    (c3_key),
      .lookup_hit    (stash_hit),
      .lookup_idx    (stash_idx),
      .lookup_tick   (stash_tick),
      .lookup_lot    (stash_lot),
      .find_key      (stash_find_key),
      .find_hit      (stash_find_hit),
      .find_position (stash_find_position),
      .read_position (stash_read_position),
      .read_entry    (stash_read_entry),
      .we            (stash_we),
      .write_position(stash_write_position),
      .wdata         (stash_wdata),
      .occupied      (stash_occupied)
  );

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      way_match[w] = way_rdata[w].valid && (way_rdata[w].key == c3_key);
    end

    c3_result     = '0;
    c3_result.seq = c3_seq;
    if (c3_lookup) begin
      c3_result.hit = (|way_match) || stash_hit;
      if (way_match[0]) begin
        c3_result.sym_idx    = way_rdata[0].sym_idx;
        c3_result.tick_class = way_rdata[0].tick_class;
        c3_result.lot_class  = way_rdata[0].lot_class;
      end else if (way_match[1]) begin
        c3_result.sym_idx    = way_rdata[1].sym_idx;
        c3_result.tick_class = way_rdata[1].tick_class;
        c3_result.lot_class  = way_rdata[1].lot_class;
      end else if (stash_hit) begin
        c3_result.sym_idx    = stash_idx;
        c3_result.tick_class = stash_tick;
        c3_result.lot_class  = stash_lot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // c4: result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= c3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c3_valid) begin
      c4_result <= c3_result;
    end
  end

  assign result.valid = c4_valid;
  assign result.data  = c4_result;

  // ---------------------------------------------------------------------------
  // Background inserter
  // ---------------------------------------------------------------------------
  pbr_cuckoo_inserter u_inserter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_valid           (cmd.valid),
      .cmd_ready           (cmd.ready),
      .cmd_data            (cmd.data),
      .status              (status),
      .clear_valid         (clear_valid),
      .clear_index         (clear_index),
      .clear_done          (clear_done),
      .sweep               (sweep),
      .sweep_addr          (sweep_addr),
      .way_we              (way_we),
      .way_waddr           (way_waddr),
      .way_wdata           (way_wdata),
      .stash_find_key      (stash_find_key),
      .stash_find_hit      (stash_find_hit),
      .stash_find_position (stash_find_position),
      .stash_read_position (stash_read_position),
      .stash_read_entry    (stash_read_entry),
      .stash_occupied      (stash_occupied),
      .stash_we            (stash_we),
      .stash_write_position(stash_write_position),
      .stash_wdata         (stash_wdata)
  );

endmodule
