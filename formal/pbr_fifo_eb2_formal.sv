// =============================================================================
// pbr_fifo_eb2_formal.sv : request buffer against the elastic buffer
// =============================================================================

module pbr_fifo_eb2_formal
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input req_t in_data,
    input logic out_ready
);

  // ---------------------------------------------------------------------------
  // Both buffers on one stream
  // ---------------------------------------------------------------------------
  logic fifo_in_ready;
  logic fifo_out_valid;
  req_t fifo_out_data;
  logic eb2_in_ready;
  logic eb2_out_valid;
  req_t eb2_out_data;

  pbr_fifo #(
      .T    (req_t),
      .DEPTH(2)
  ) fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (in_data),
      .out_valid(fifo_out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out_data),
      .count    ()
  );

  pbr_eb2 #(
      .T(req_t)
  ) eb2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (eb2_in_ready),
      .in_data  (in_data),
      .out_valid(eb2_out_valid),
      .out_ready(out_ready),
      .out_data (eb2_out_data)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  // ---------------------------------------------------------------------------
  // Matching state
  // ---------------------------------------------------------------------------
  // The FIFO head entry stands for the main slot and the entry after it for
  // the skid slot. The data of an empty slot differs and is not compared.
  logic [1:0] eb2_count;
  logic       fifo_after;
  req_t       fifo_head_word;
  req_t       fifo_after_word;

  assign eb2_count       = 2'(eb2.main_valid) + 2'(eb2.skid_valid);
  assign fifo_after      = ~fifo.head;
  assign fifo_head_word  = fifo.u_storage.mem[fifo.head];
  assign fifo_after_word = fifo.u_storage.mem[fifo_after];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started) begin
      a_ready_equal : assert (fifo_in_ready == eb2_in_ready);
      a_valid_equal : assert (fifo_out_valid == eb2_out_valid);
      a_data_equal : assert (!fifo_out_valid || fifo_out_data == eb2_out_data);

      h_skid_behind_main : assert (!eb2.skid_valid || eb2.main_valid);
      h_count : assert (fifo.count == eb2_count);
      h_tail : assert (fifo.tail == (fifo.head ^ fifo.count[0]));
      h_main_word : assert (!eb2.main_valid || fifo_head_word == eb2.main_data);
      h_skid_word : assert (!eb2.skid_valid || fifo_after_word == eb2.skid_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  logic fifo_push;
  logic fifo_pop;
  logic eb2_push;
  logic eb2_pop;

  assign fifo_push = in_valid && fifo_in_ready;
  assign fifo_pop  = fifo_out_valid && out_ready;
  assign eb2_push  = in_valid && eb2_in_ready;
  assign eb2_pop   = eb2_out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_full : cover (!fifo_in_ready && !eb2_in_ready && fifo_out_valid && eb2_out_valid);
      c_full_pop : cover (!fifo_in_ready && fifo_pop && eb2_pop && in_valid);
      c_pop_push_one : cover (fifo.count == 2'd1 && fifo_push && fifo_pop && eb2_push && eb2_pop);
      // Output data while the output is not valid is the one visible
      // difference, so its reach is shown rather than asserted away
      c_idle_data_differs : cover (!fifo_out_valid && fifo_out_data != eb2_out_data);
    end
  end

endmodule
