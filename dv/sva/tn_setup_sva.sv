// Bound checkers for tn_setup and its arithmetic core

module tn_setup_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_bin_start,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [255:0] s_axis_tdata,
    input logic         su_bin_valid,
    input logic         bn_su_ready,
    input logic [  1:0] su_bin_kind,
    input logic [511:0] su_bin_record,
    input logic [  1:0] su_bin_slot,
    input logic         su_slot_load,
    input logic [  1:0] su_slot_load_idx,
    input logic         ls_slot_release,
    input logic [  1:0] ls_slot_release_idx,
    input logic         su_cnt_tri_in,
    input logic         su_cnt_culled,
    input logic         open_q,
    input logic         f1_take_state,
    input logic         free_found,
    input logic         core_cull
);

  // no transfer while in reset
  always @(posedge clk) begin
    if (!rst_n) assert (!s_axis_tready);
  end

  // stream window
  a_ready_open :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> open_q);
  a_close_on_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tready && (s_axis_tdata[3:0] == 4'd3) && !ax_bin_start
    |=> !s_axis_tready);

  // setup to bin handshake
  a_bin_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_bin_valid && !bn_su_ready |=> su_bin_valid && $stable(
      su_bin_kind
  ) && $stable(
      su_bin_record
  ) && $stable(
      su_bin_slot
  ));
  a_bin_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_bin_valid |-> (su_bin_kind == 2'd0) || (su_bin_kind == 2'd1));
  a_eof_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_bin_valid && (su_bin_kind == 2'd1) |-> (su_bin_record == '0));
  a_record_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_bin_valid |-> (su_bin_record[511:484] == '0) && (su_bin_record[402:396] == '0));

  // draw-state slots: a load only into a free slot, and never the one a release names
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) f1_take_state |-> free_found);
  a_load_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_load && ls_slot_release |-> su_slot_load_idx != ls_slot_release_idx);

  // a cull from the core and one from decode never share a pulse
  a_cull_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) core_cull |=> su_cnt_culled);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    su_bin_valid && !bn_su_ready ##1 su_bin_valid && bn_su_ready);
  c_eof :
  cover property (@(posedge clk) disable iff (!rst_n)
    su_bin_valid && bn_su_ready && (su_bin_kind == 2'd1));
  c_tri_in :
  cover property (@(posedge clk) disable iff (!rst_n) su_cnt_tri_in);

endmodule

module tn_setup_core_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] su_pos_q,
    input logic [ 1:0] su_sub_q,
    input logic [ 5:0] su_valid_ph,
    input logic [ 5:0] su_large_ph,
    input logic        su_large_mode,
    input logic        iss_take,
    input logic        iss_large,
    input logic        out_valid,
    input logic        out_ready,
    input logic        su_slot_tick,
    input logic [ 6:0] su_rshift_x_q,
    input logic [ 6:0] su_rshift_y_q,
    input logic        su_rzero_x_q,
    input logic        su_rzero_y_q,
    input logic [33:0] su_q2_s2,
    input logic        su_steep_x_ph3,
    input logic        su_steep_y_ph3,
    input logic        su_nzx_ph    [1:3],
    input logic        su_nzy_ph    [1:3],
    input logic [33:0] su_corr_x_q,
    input logic [33:0] su_corr_y_q,
    input logic [47:0] su_fix_x_q,
    input logic [47:0] su_fix_y_q,
    input logic [43:0] su_area_ph4,
    input logic        su_fix_on_x_ph4,
    input logic        su_fix_on_y_ph4,
    input logic [ 1:0] su_div_x_done,
    input logic [ 1:0] su_div_y_done,
    input logic        su_div_bank_q,
    input logic [ 5:0] su_eof_ph,
    input logic        su_dzero_ph  [0:5]
);

  // EOF tokens and zero-area triangles run through the schedule on don't-care data
  wire live_tri = su_valid_ph[3] && !su_eof_ph[3] && !su_dzero_ph[3];
  wire live_x = live_tri && !su_steep_x_ph3 && !su_nzx_ph[3];
  wire live_y = live_tri && !su_steep_y_ph3 && !su_nzy_ph[3];
  wire live4 = su_valid_ph[4] && !su_eof_ph[4] && !su_dzero_ph[4];

  a_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n) su_pos_q <= 4'd11);
  a_sub_small :
  assert property (@(posedge clk) disable iff (!rst_n) !su_large_mode |-> su_sub_q == 2'd0);

  // a large triangle is alone in the schedule
  a_large_alone :
  assert property (@(posedge clk) disable iff (!rst_n) |(su_valid_ph & su_large_ph) |-> $onehot(
      su_valid_ph
  ));
  a_large_issue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) iss_take && iss_large |-> su_valid_ph == '0);

  // output register is only reloaded once taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  // The correction is a right shift, and q2 stays positive, for every live gradient.
  a_corr_shift_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd7) && live_x && !su_rzero_x_q |-> !su_rshift_x_q[6]);
  a_corr_shift_y :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd8) && live_y && !su_rzero_y_q |-> !su_rshift_y_q[6]);
  a_q2_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (((su_pos_q == 4'd10) && live_x) || ((su_pos_q == 4'd11) && live_y)) |-> !su_q2_s2[33]);

  // The correction fits the lanes' 18-bit operand with the rounding bit added.
  a_corr_narrow_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd8) && live_x |-> su_corr_x_q < 34'd65536);
  a_corr_narrow_y :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd9) && live_y |-> su_corr_y_q < 34'd65536);

  // The last residual of a lane-path gradient lies in [-2a, 4a), so one step rounds it.
  function automatic logic in_window(input logic [47:0] s, input logic [43:0] a);
    logic signed [49:0] value;
    logic signed [49:0] area;
    begin
      value = {{2{s[47]}}, s};
      area = {6'd0, a};
      in_window = (value >= -2 * area) && (value < 4 * area);
    end
  endfunction

  a_fix_window_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd2) && live4 && su_fix_on_x_ph4 |-> in_window(su_fix_x_q, su_area_ph4));
  a_fix_window_y :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd3) && live4 && su_fix_on_y_ph4 |-> in_window(su_fix_y_q, su_area_ph4));

  // A steep quotient is taken at slot 10 (x) or 11 (y) of the fourth window with no
  // wait, so its divider must be done by then.
  wire div_x_ready = su_div_bank_q ? su_div_x_done[0] : su_div_x_done[1];
  wire div_y_ready = su_div_bank_q ? su_div_y_done[0] : su_div_y_done[1];

  a_div_x_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd10) && live_tri && su_steep_x_ph3 && !su_nzx_ph[3] |-> div_x_ready);
  a_div_y_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd11) && live_tri && su_steep_y_ph3 && !su_nzy_ph[3] |-> div_y_ready);

  c_large :
  cover property (@(posedge clk) disable iff (!rst_n) iss_take && iss_large);
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) su_valid_ph[0] && su_valid_ph[5]);
  c_div_steep :
  cover property (@(posedge clk) disable iff (!rst_n)
    su_slot_tick && (su_pos_q == 4'd10) && live_tri && su_steep_x_ph3 && !su_large_mode);

endmodule

bind tn_setup tn_setup_sva u_sva (.*);
bind tn_setup_core tn_setup_core_sva u_sva (
    .*,
    .su_rshift_x_q(u_grad.su_rshift_x_q),
    .su_rshift_y_q(u_grad.su_rshift_y_q),
    .su_rzero_x_q (u_grad.su_rzero_x_q),
    .su_rzero_y_q (u_grad.su_rzero_y_q),
    .su_q2_s2     (u_grad.su_q2_s2),
    .su_steep_x_ph3  (u_grad.su_steep_x_ph3),
    .su_steep_y_ph3  (u_grad.su_steep_y_ph3),
    .su_nzx_ph    (u_grad.su_nzx_ph),
    .su_nzy_ph    (u_grad.su_nzy_ph),
    .su_corr_x_q  (u_grad.su_corr_x_q),
    .su_corr_y_q  (u_grad.su_corr_y_q),
    .su_area_ph4  (u_round.su_area_ph4),
    .su_fix_on_x_ph4(u_round.su_fix_on_x_ph4),
    .su_fix_on_y_ph4(u_round.su_fix_on_y_ph4),
    .su_div_x_done(u_grad.su_div_x_done),
    .su_div_y_done(u_grad.su_div_y_done),
    .su_div_bank_q(u_grad.su_div_bank_q),
    .su_dzero_ph  (u_grad.su_dzero_ph)
);

module tn_setup_grad_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] su_div_x_start,
    input logic [1:0] su_div_y_start,
    input logic [1:0] su_div_x_done,
    input logic [1:0] su_div_y_done
);

  // a division never starts on a divider that is still busy
  a_div_x_free :
  assert property (@(posedge clk) disable iff (!rst_n) |(su_div_x_start & ~su_div_x_done) == 1'b0);
  a_div_y_free :
  assert property (@(posedge clk) disable iff (!rst_n) |(su_div_y_start & ~su_div_y_done) == 1'b0);

  c_div_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n) &(~su_div_x_done));

endmodule

bind tn_setup_grad tn_setup_grad_sva u_sva (.*);
