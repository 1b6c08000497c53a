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
    input logic [ 3:0] pos,
    input logic [ 1:0] sub,
    input logic [ 5:0] ph_valid,
    input logic [ 5:0] ph_large,
    input logic        mode_large,
    input logic        iss_take,
    input logic        iss_large,
    input logic        out_valid,
    input logic        out_ready,
    input logic        slot_tick,
    input logic [ 6:0] rshift_x_q,
    input logic [ 6:0] rshift_y_q,
    input logic        rzero_x_q,
    input logic        rzero_y_q,
    input logic [33:0] q2_s2,
    input logic        steep_x3,
    input logic        steep_y3,
    input logic        nzx_ph    [1:3],
    input logic        nzy_ph    [1:3],
    input logic [33:0] corr_x_q,
    input logic [33:0] corr_y_q,
    input logic [47:0] fix_x_q,
    input logic [47:0] fix_y_q,
    input logic [43:0] area_ph4,
    input logic        fix_on_x_ph4,
    input logic        fix_on_y_ph4,
    input logic [ 1:0] div_x_done,
    input logic [ 1:0] div_y_done,
    input logic        div_bank_q,
    input logic [ 5:0] ph_eof,
    input logic        dzero_ph  [0:5]
);

  // EOF tokens and zero-area triangles run through the schedule on don't-care data
  wire live_tri = ph_valid[3] && !ph_eof[3] && !dzero_ph[3];
  wire live_x = live_tri && !steep_x3 && !nzx_ph[3];
  wire live_y = live_tri && !steep_y3 && !nzy_ph[3];
  wire live4 = ph_valid[4] && !ph_eof[4] && !dzero_ph[4];

  a_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n) pos <= 4'd11);
  a_sub_small :
  assert property (@(posedge clk) disable iff (!rst_n) !mode_large |-> sub == 2'd0);

  // a large triangle is alone in the schedule
  a_large_alone :
  assert property (@(posedge clk) disable iff (!rst_n) |(ph_valid & ph_large) |-> $onehot(
      ph_valid
  ));
  a_large_issue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) iss_take && iss_large |-> ph_valid == '0);

  // output register is only reloaded once taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  // The correction is a right shift, and q2 stays positive, for every live gradient.
  a_corr_shift_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd7) && live_x && !rzero_x_q |-> !rshift_x_q[6]);
  a_corr_shift_y :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd8) && live_y && !rzero_y_q |-> !rshift_y_q[6]);
  a_q2_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (((pos == 4'd10) && live_x) || ((pos == 4'd11) && live_y)) |-> !q2_s2[33]);

  // The correction fits the lanes' 18-bit operand with the rounding bit added.
  a_corr_narrow_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd8) && live_x |-> corr_x_q < 34'd65536);
  a_corr_narrow_y :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd9) && live_y |-> corr_y_q < 34'd65536);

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
    slot_tick && (pos == 4'd2) && live4 && fix_on_x_ph4 |-> in_window(fix_x_q, area_ph4));
  a_fix_window_y :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd3) && live4 && fix_on_y_ph4 |-> in_window(fix_y_q, area_ph4));

  // A steep quotient is taken at slot 10 (x) or 11 (y) of the fourth window with no
  // wait, so its divider must be done by then.
  wire div_x_ready = div_bank_q ? div_x_done[0] : div_x_done[1];
  wire div_y_ready = div_bank_q ? div_y_done[0] : div_y_done[1];

  a_div_x_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd10) && live_tri && steep_x3 && !nzx_ph[3] |-> div_x_ready);
  a_div_y_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd11) && live_tri && steep_y3 && !nzy_ph[3] |-> div_y_ready);

  c_large :
  cover property (@(posedge clk) disable iff (!rst_n) iss_take && iss_large);
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) ph_valid[0] && ph_valid[5]);
  c_div_steep :
  cover property (@(posedge clk) disable iff (!rst_n)
    slot_tick && (pos == 4'd10) && live_tri && steep_x3 && !mode_large);

endmodule

bind tn_setup tn_setup_sva u_sva (.*);
bind tn_setup_core tn_setup_core_sva u_sva (
    .*,
    .rshift_x_q(u_grad.rshift_x_q),
    .rshift_y_q(u_grad.rshift_y_q),
    .rzero_x_q (u_grad.rzero_x_q),
    .rzero_y_q (u_grad.rzero_y_q),
    .q2_s2     (u_grad.q2_s2),
    .steep_x3  (u_grad.steep_x3),
    .steep_y3  (u_grad.steep_y3),
    .nzx_ph    (u_grad.nzx_ph),
    .nzy_ph    (u_grad.nzy_ph),
    .corr_x_q  (u_grad.corr_x_q),
    .corr_y_q  (u_grad.corr_y_q),
    .area_ph4  (u_round.area_ph4),
    .fix_on_x_ph4(u_round.fix_on_x_ph4),
    .fix_on_y_ph4(u_round.fix_on_y_ph4),
    .div_x_done(u_grad.div_x_done),
    .div_y_done(u_grad.div_y_done),
    .div_bank_q(u_grad.div_bank_q),
    .dzero_ph  (u_grad.dzero_ph)
);

module tn_setup_grad_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] div_x_start,
    input logic [1:0] div_y_start,
    input logic [1:0] div_x_done,
    input logic [1:0] div_y_done
);

  // a division never starts on a divider that is still busy
  a_div_x_free :
  assert property (@(posedge clk) disable iff (!rst_n) |(div_x_start & ~div_x_done) == 1'b0);
  a_div_y_free :
  assert property (@(posedge clk) disable iff (!rst_n) |(div_y_start & ~div_y_done) == 1'b0);

  c_div_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n) &(~div_x_done));

endmodule

bind tn_setup_grad tn_setup_grad_sva u_sva (.*);
