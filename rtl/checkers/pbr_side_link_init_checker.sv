// =============================================================================
// pbr_side_link_init_checker.sv : side link round and epoch assertions
// =============================================================================

module pbr_side_link_init_checker
  import pbr_link_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_up,
    input link_state_e               link_state,
    input logic        [EPOCH_W-1:0] epoch,
    input logic                      epoch_new,
    input logic                      epoch_resumed
);

  // The link comes up only through a completed round
  a_up_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_state != LINK_UP ##1 link_state == LINK_UP |-> $past(
      epoch_new || epoch_resumed
  ));

  a_down_follows_phy :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |=> link_state == LINK_DOWN);

  // The epoch moves only at a new epoch, and is never 0 once established
  a_epoch_moves_on_new :
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_new |=> epoch == $past(epoch));

  a_epoch_changes_on_new :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_new |=> epoch != $past(epoch));

  a_epoch_set_when_up :
  assert property (@(posedge clk) disable iff (!rst_n) link_state == LINK_UP |-> epoch != '0);

endmodule

bind pbr_side_link_init pbr_side_link_init_checker u_pbr_side_link_init_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (link_up),
    .link_state   (link_state),
    .epoch        (epoch),
    .epoch_new    (epoch_new),
    .epoch_resumed(epoch_resumed)
);
