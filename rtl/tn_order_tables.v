// Draw-state and gradient tables with their reference counts

module tn_order_tables #(
    parameter integer ST_W  = 148,
    parameter integer REF_W = 8
) (
    input  wire            clk,
    input  wire            rst_n,
    // loads from tn_rast
    input  wire            state_load,
    input  wire [     1:0] state_load_idx,
    input  wire [ST_W-1:0] state_load_data,
    input  wire            grad_load,
    input  wire [     2:0] grad_load_idx,
    input  wire [    38:0] grad_load_x,
    input  wire [    38:0] grad_load_y,
    // a queued quad holds its entries
    input  wire            hold_quad,
    input  wire            hold_late,
    input  wire [     1:0] hold_state_idx,
    input  wire [     2:0] hold_grad_idx,
    // release reads them and lets go
    input  wire            read_quad,
    input  wire            read_late,
    input  wire [     1:0] read_state_idx,
    input  wire [     2:0] read_grad_idx,
    output wire [ST_W-1:0] read_state,
    output wire [    38:0] read_grad_x,
    output wire [    38:0] read_grad_y,
    output wire [     3:0] state_free,
    output wire [     7:0] grad_free
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [ST_W-1:0] state_table_q[0:TN_NSTATE-1];
  reg [TN_GRAD_W-1:0] grad_x_q[0:TN_NGRAD-1];
  reg [TN_GRAD_W-1:0] grad_y_q[0:TN_NGRAD-1];
  reg [REF_W-1:0] state_refs_q[0:TN_NSTATE-1];
  reg [REF_W-1:0] grad_refs_q[0:TN_NGRAD-1];

  always @(posedge clk) begin
    if (state_load) begin
      state_table_q[state_load_idx] <= state_load_data;
    end
    if (grad_load) begin
      grad_x_q[grad_load_idx] <= grad_load_x;
      grad_y_q[grad_load_idx] <= grad_load_y;
    end
  end

  assign read_state  = state_table_q[read_state_idx];
  assign read_grad_x = grad_x_q[read_grad_idx];
  assign read_grad_y = grad_y_q[read_grad_idx];

  // reference counts
  genvar entry;
  generate
    for (entry = 0; entry < TN_NSTATE; entry = entry + 1) begin : g_state_ref
      localparam [TN_STATE_IDX_W-1:0] IDX = entry;

      wire up = hold_quad && (hold_state_idx == IDX);
      wire down = read_quad && (read_state_idx == IDX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_refs_q[entry] <= {REF_W{1'b0}};
        end else if (up && !down) begin
          state_refs_q[entry] <= state_refs_q[entry] + 1'b1;
        end else if (down && !up) begin
          state_refs_q[entry] <= state_refs_q[entry] - 1'b1;
        end
      end

      assign state_free[entry] = (state_refs_q[entry] == {REF_W{1'b0}});
    end

    for (entry = 0; entry < TN_NGRAD; entry = entry + 1) begin : g_grad_ref
      localparam [TN_GRAD_IDX_W-1:0] IDX = entry;

      wire up = hold_quad && hold_late && (hold_grad_idx == IDX);
      wire down = read_late && (read_grad_idx == IDX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          grad_refs_q[entry] <= {REF_W{1'b0}};
        end else if (up && !down) begin
          grad_refs_q[entry] <= grad_refs_q[entry] + 1'b1;
        end else if (down && !up) begin
          grad_refs_q[entry] <= grad_refs_q[entry] - 1'b1;
        end
      end

      assign grad_free[entry] = (grad_refs_q[entry] == {REF_W{1'b0}});
    end
  endgenerate

endmodule
