// =============================================================================
// pbr_book_probe.sv : bucket and overflow CAM reads for the walker
// =============================================================================

module pbr_book_probe
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Op at c2
    input logic op_valid,
    // Only the kind, the CAM flag and the buckets are read
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t  op,
    /* verilator lint_on UNUSEDSIGNAL */

    // Index write-back in this cycle and the key that it writes
    input index_write_t write_back,
    input order_key_t   write_key,

    // Index ways read for the op in c3
    // The slot of a way is not returned
    /* verilator lint_off UNUSEDSIGNAL */
    input index_way_t index_rdata[2][BOOK_WAYS],
    /* verilator lint_on UNUSEDSIGNAL */

    // Overflow CAM
    input logic       [CAM_DEPTH-1:0] cam_valid,
    input order_key_t                 cam_key  [CAM_DEPTH],

    // Result at c4
    output probe_result_t probe_result
);

  if (CAM_DEPTH != PROBE_KEYS) begin : g_bad_cam
    $error("pbr_book_probe: the CAM probe returns exactly PROBE_KEYS entries");
  end

  typedef logic [1:0][BOOK_WAYS-1:0] way_map_t;

  // The set bit of the write is not needed to place it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic way_map_t written(input index_write_t update,
                                       input logic [BOOK_BKT_W-1:0] book0,
                                       input logic [BOOK_BKT_W-1:0] book1);
    way_map_t hits;
    hits = '0;
    if (update.valid && (update.bucket == (update.bank ? book1 : book0))) begin
      hits[update.bank][update.way] = 1'b1;
    end
    return hits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // c2: probe and the write-back that the index read misses
  // ---------------------------------------------------------------------------
  logic                        probe3;
  logic                        cam3;
  logic       [BOOK_BKT_W-1:0] bucket0_3;
  logic       [BOOK_BKT_W-1:0] bucket1_3;
  way_map_t                    early_hits3;
  logic                        early_set3;
  order_key_t                  early_key3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe3 <= 1'b0;
    end else begin
      probe3 <= op_valid && (op.kind == OP_PROBE);
    end
  end

  always_ff @(posedge clk) begin
    cam3        <= op.probe_cam;
    bucket0_3   <= op.hash.book0;
    bucket1_3   <= op.hash.book1;
    early_hits3 <= written(write_back, op.hash.book0, op.hash.book1);
    early_set3  <= write_back.set;
    early_key3  <= write_key;
  end

  // ---------------------------------------------------------------------------
  // c3: ways as committed up to the probe's c2
  // ---------------------------------------------------------------------------
  // The read in c2 misses the write-back of c2, which the RAM takes at the
  // same edge, and the write-back of c3 belongs to the op that committed in
  // the probe's c2. Both are laid over the read, the later one on top, so
  // the result holds every order committed up to and including c2 and no
  // key of a way that such a commit cleared. The CAM flops already hold the
  // commit of c2.
  way_map_t                    late_hits3;
  logic       [PROBE_KEYS-1:0] found3;
  probe_key_t [PROBE_KEYS-1:0] keys3;

  assign late_hits3 = written(write_back, bucket0_3, bucket1_3);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < BOOK_WAYS; w++) begin
        found3[b*BOOK_WAYS+w]     = index_rdata[b][w].valid;
        keys3[b*BOOK_WAYS+w].port = index_rdata[b][w].key.port;
        keys3[b*BOOK_WAYS+w].coid = index_rdata[b][w].key.coid;
        if (early_hits3[b][w]) begin
          found3[b*BOOK_WAYS+w]     = early_set3;
          keys3[b*BOOK_WAYS+w].port = early_key3.port;
          keys3[b*BOOK_WAYS+w].coid = early_key3.coid;
        end
        if (late_hits3[b][w]) begin
          found3[b*BOOK_WAYS+w]     = write_back.set;
          keys3[b*BOOK_WAYS+w].port = write_key.port;
          keys3[b*BOOK_WAYS+w].coid = write_key.coid;
        end
      end
    end
    if (cam3) begin
      for (int e = 0; e < CAM_DEPTH; e++) begin
        found3[e]     = cam_valid[e];
        keys3[e].port = cam_key[e].port;
        keys3[e].coid = cam_key[e].coid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------
  logic                        result_valid;
  logic       [PROBE_KEYS-1:0] result_found;
  probe_key_t [PROBE_KEYS-1:0] result_keys;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_found <= '0;
    end else begin
      result_valid <= probe3;
      result_found <= probe3 ? found3 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe3) result_keys <= keys3;
  end

  assign probe_result.valid = result_valid;
  assign probe_result.found = result_found;
  assign probe_result.keys  = result_keys;

endmodule
