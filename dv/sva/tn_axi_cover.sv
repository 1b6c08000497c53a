// Test-plan cover points of tn_axi: an error response to every client

module tn_axi_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       ax_ls_r_valid,
    input logic       ls_r_ready,
    input logic [1:0] ax_ls_r_resp,
    input logic       ax_ls_b_valid,
    input logic       ls_b_ready,
    input logic [1:0] ax_ls_b_resp,
    input logic       ax_wkl_r_valid,
    input logic       wk_lst_r_ready,
    input logic [1:0] ax_wkl_r_resp,
    input logic       ax_wkr_r_valid,
    input logic       wk_rec_r_ready,
    input logic [1:0] ax_wkr_r_resp,
    input logic       ax_tl_r_valid,
    input logic       tl_r_ready,
    input logic [1:0] ax_tl_r_resp,
    input logic       ax_tl_b_valid,
    input logic       tl_b_ready,
    input logic [1:0] ax_tl_b_resp,
    input logic       wk_err_pointer
);

  c_error_list_read :
  cover property (@(posedge clk) disable iff (!rst_n) ax_ls_r_valid && ls_r_ready && ax_ls_r_resp[1]);
  c_error_list_write :
  cover property (@(posedge clk) disable iff (!rst_n) ax_ls_b_valid && ls_b_ready && ax_ls_b_resp[1]);
  c_error_walk_table :
  cover property (@(posedge clk) disable iff (!rst_n) ax_wkl_r_valid && wk_lst_r_ready && ax_wkl_r_resp[1]);
  c_error_walk_record :
  cover property (@(posedge clk) disable iff (!rst_n) ax_wkr_r_valid && wk_rec_r_ready && ax_wkr_r_resp[1]);
  c_error_tile_read :
  cover property (@(posedge clk) disable iff (!rst_n) ax_tl_r_valid && tl_r_ready && ax_tl_r_resp[1]);
  c_error_tile_write :
  cover property (@(posedge clk) disable iff (!rst_n) ax_tl_b_valid && tl_b_ready && ax_tl_b_resp[1]);

  // A pointer check after a bad read (design review row 7). The chain and
  // entry checks need list memory that the block did not write, which the
  // memory model never returns, so they have no cover point here.
  c_walk_pointer_error :
  cover property (@(posedge clk) disable iff (!rst_n) wk_err_pointer);

endmodule

bind tn_axi tn_axi_cov u_points (.*);
