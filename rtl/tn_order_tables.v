// Draw-state and gradient tables with their reference counts
//
// A late primitive's gradients arrive with its first late quad, under a name
// that differs from the previous late primitive's. A new name takes a free
// entry of our own, so an entry is held only by quads in the queue while a
// name only has to last until the next primitive's arrives.

module tn_order_tables #(
    parameter integer REF_W = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    // loads from tn_rast
    input  wire         state_load,
    input  wire [  1:0] state_load_idx,
    input  wire [255:0] state_load_data,
    input  wire [ 42:0] grad_load_x,
    input  wire [ 42:0] grad_load_y,
    // a queued quad holds its entries, a late one the entry of its name
    input  wire         hold_quad,
    input  wire         hold_late,
    input  wire [  1:0] hold_state_idx,
    input  wire [  2:0] hold_grad_name,
    output wire [  3:0] hold_grad_idx,
    // gradients are read a clock before the quad's words enter the depth
    // calculation and stay until the next read
    input  wire         grad_read,
    input  wire [  3:0] grad_read_idx,
    input  wire         grad_drop,
    input  wire [  3:0] grad_idx,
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
    output wire [  7:0] grad_free,
    output wire         grad_room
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
  localparam integer NENTRY = 16;
  localparam integer ENTRY_W = 4;
  localparam integer GRAD_PAIR_W = 2 * TN_GRAD_W;

  reg [TN_ZS_W-1:0] zs_table_q[0:TN_NSTATE-1];
  reg [BLEND_W-1:0] blend_table_q[0:TN_NSTATE-1];
  reg [REF_W-1:0] state_refs_q[0:TN_NSTATE-1];
  reg [REF_W-1:0] grad_refs_q[0:NENTRY-1];
  wire [NENTRY-1:0] grad_unheld;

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
  end

  // current name and its entry
  reg [TN_GRAD_IDX_W-1:0] grad_name_q;
  reg [ENTRY_W-1:0] grad_cur_q;
  reg grad_cur_valid_q;

  wire [NENTRY-1:0] grad_cur_bit = {{(NENTRY - 1) {1'b0}}, grad_cur_valid_q} << grad_cur_q;
  wire [NENTRY-1:0] grad_idle = grad_unheld & ~grad_cur_bit;

  reg [ENTRY_W-1:0] grad_pick;
  integer pick;

  always @(*) begin
    grad_pick = {ENTRY_W{1'b0}};
    for (pick = NENTRY - 1; pick >= 0; pick = pick - 1) begin
      if (grad_idle[pick]) begin
        grad_pick = pick[ENTRY_W-1:0];
      end
    end
  end

  wire late_quad = hold_quad && hold_late;
  wire grad_new = late_quad && (!grad_cur_valid_q || (hold_grad_name != grad_name_q));

  assign hold_grad_idx = grad_new ? grad_pick : grad_cur_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_name_q      <= {TN_GRAD_IDX_W{1'b0}};
      grad_cur_q       <= {ENTRY_W{1'b0}};
      grad_cur_valid_q <= 1'b0;
    end else if (grad_new) begin
      grad_name_q      <= hold_grad_name;
      grad_cur_q       <= grad_pick;
      grad_cur_valid_q <= 1'b1;
    end
  end

  // Only the current name is taken, so tn_rast can pick any other. The
  // ready to tn_rast needs two idle entries, because a new primitive can take
  // one in the clock the ready is computed for the next.
  assign grad_free = ~({{(TN_NGRAD - 1) {1'b0}}, grad_cur_valid_q} << grad_name_q);
  assign grad_room = ((grad_idle & (grad_idle - 1'b1)) != {NENTRY{1'b0}});

  // An entry is loaded only while idle and read only while held, so a read
  // never meets a load of the same entry.
  wire [GRAD_PAIR_W-1:0] grad_pair;

  tn_ram_1r1w #(
      .DEPTH (NENTRY),
      .WIDTH (GRAD_PAIR_W),
      .ADDR_W(ENTRY_W)
  ) u_grad_ram (
      .clk    (clk),
      .wr_en  (grad_new),
      .wr_addr(grad_pick),
      .wr_data({grad_load_y, grad_load_x}),
      .wr_mask({GRAD_PAIR_W{1'b1}}),
      .rd_en  (grad_read),
      .rd_addr(grad_read_idx),
      .rd_data(grad_pair)
  );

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
  assign grad_x = grad_pair[TN_GRAD_W-1:0];
  assign grad_y = grad_pair[TN_GRAD_W+:TN_GRAD_W];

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

    for (entry = 0; entry < NENTRY; entry = entry + 1) begin : g_grad_ref
      localparam [ENTRY_W-1:0] IDX = entry;

      wire up = late_quad && (hold_grad_idx == IDX);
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

      assign grad_unheld[entry] = (grad_refs_q[entry] == {REF_W{1'b0}});
    end
  endgenerate

endmodule
