// Draw-state and gradient tables with their reference counts

module tn_order_tables #(
    parameter integer REF_W = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    // loads from tn_rast
    input  wire         state_load,
    input  wire [  1:0] state_load_idx,
    input  wire [255:0] state_load_data,
    input  wire         grad_load,
    input  wire [  2:0] grad_load_idx,
    input  wire [ 42:0] grad_load_x,
    input  wire [ 42:0] grad_load_y,
    // a queued quad holds its entries
    input  wire         hold_quad,
    input  wire         hold_late,
    input  wire [  1:0] hold_state_idx,
    input  wire [  2:0] hold_grad_idx,
    // gradients are read as the quad's words enter the depth calculation
    input  wire         grad_drop,
    input  wire [  2:0] grad_idx,
    output wire [ 42:0] grad_x,
    output wire [ 42:0] grad_y,
    // draw state is read by the word buffer until the quad's last word, with
    // zs and blend registered one clock after their index
    input  wire         state_drop,
    input  wire [  1:0] state_drop_idx,
    input  wire [  1:0] zs_idx,
    output wire [ 85:0] zs,
    input  wire [  1:0] blend_idx,
    output wire [ 66:0] blend,
    output wire [  3:0] blend_en,
    output wire [  3:0] state_early,
    output wire [  3:0] state_free,
    output wire [  7:0] grad_free
);

  // The shared include holds every unit's constants, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Blend fields are kept as {constant, factors and operations, write mask,
  // enable}, so the enable is bit 0.
  localparam integer CONST_W = 4 * TN_CHAN_W;
  localparam integer FUNC_W = TN_DS_CONST - TN_DS_RGB_SRC;
  localparam integer BLEND_W = CONST_W + FUNC_W + 5;

  reg [TN_ZS_W-1:0] zs_table_q[0:TN_NSTATE-1];
  reg [BLEND_W-1:0] blend_table_q[0:TN_NSTATE-1];
  reg [TN_GRAD_W-1:0] grad_x_q[0:TN_NGRAD-1];
  reg [TN_GRAD_W-1:0] grad_y_q[0:TN_NGRAD-1];
  reg [REF_W-1:0] state_refs_q[0:TN_NSTATE-1];
  reg [REF_W-1:0] grad_refs_q[0:TN_NGRAD-1];

  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 3:0 are the packet type, and the cull mode only matters to tn_setup.
  wire [TN_STATE_W-1:0] load = state_load_data;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (state_load) begin
      zs_table_q[state_load_idx] <= load[TN_ZS_LSB+:TN_ZS_W];
      blend_table_q[state_load_idx] <= {
        load[TN_DS_CONST+:CONST_W],
        load[TN_DS_RGB_SRC+:FUNC_W],
        load[TN_DS_WMASK+:4],
        load[TN_DS_BLEND_EN]
      };
    end
    if (grad_load) begin
      grad_x_q[grad_load_idx] <= grad_load_x;
      grad_y_q[grad_load_idx] <= grad_load_y;
    end
  end

  // Loads only go to entries that no queued quad holds, and every read is for
  // a held entry, so a registered read never needs the load data.
  reg [TN_ZS_W-1:0] zs_q;
  reg [BLEND_W-1:0] blend_q;

  always @(posedge clk) begin
    zs_q    <= zs_table_q[zs_idx];
    blend_q <= blend_table_q[blend_idx];
  end

  assign zs     = zs_q;
  assign blend  = blend_q;
  assign grad_x = grad_x_q[grad_idx];
  assign grad_y = grad_y_q[grad_idx];

  // reference counts
  genvar entry;
  generate
    for (entry = 0; entry < TN_NSTATE; entry = entry + 1) begin : g_state_ref
      localparam [TN_STATE_IDX_W-1:0] IDX = entry;

      wire up = hold_quad && (hold_state_idx == IDX);
      wire down = state_drop && (state_drop_idx == IDX);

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
      assign blend_en[entry] = blend_table_q[entry][0];
      assign state_early[entry] = zs_table_q[entry][TN_DS_EARLY_OK-TN_ZS_LSB];
    end

    for (entry = 0; entry < TN_NGRAD; entry = entry + 1) begin : g_grad_ref
      localparam [TN_GRAD_IDX_W-1:0] IDX = entry;

      wire up = hold_quad && hold_late && (hold_grad_idx == IDX);
      wire down = grad_drop && (grad_idx == IDX);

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
