// Depth and stencil test and update of one sample lane

module tn_zs_test (
    input  wire        depth_fmt,
    input  wire        lane_en,
    input  wire [31:0] stored,
    input  wire [23:0] sample_z,
    input  wire        depth_en,
    input  wire        depth_wr,
    input  wire [ 2:0] depth_fn,
    input  wire        sten_en,
    input  wire [35:0] face,
    output wire [31:0] result,
    output wire        pass
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines far more than one unit uses.
  `include "tn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // compare helper
  function cmp_true;
    input [2:0] fn;
    input lt;
    input eq;
    begin
      case (fn)
        TN_CMP_NEVER:    cmp_true = 1'b0;
        TN_CMP_LESS:     cmp_true = lt;
        TN_CMP_EQUAL:    cmp_true = eq;
        TN_CMP_LEQUAL:   cmp_true = lt | eq;
        TN_CMP_GREATER:  cmp_true = ~lt & ~eq;
        TN_CMP_NOTEQUAL: cmp_true = ~eq;
        TN_CMP_GEQUAL:   cmp_true = ~lt;
        default:         cmp_true = 1'b1;
      endcase
    end
  endfunction

  // stencil operation helper
  function [7:0] sten_op;
    input [2:0] op;
    input [7:0] value;
    input [7:0] ref_value;
    begin
      case (op)
        TN_SOP_KEEP:      sten_op = value;
        TN_SOP_ZERO:      sten_op = 8'd0;
        TN_SOP_REPLACE:   sten_op = ref_value;
        TN_SOP_INCR_SAT:  sten_op = (value == 8'hFF) ? value : value + 8'd1;
        TN_SOP_DECR_SAT:  sten_op = (value == 8'h00) ? value : value - 8'd1;
        TN_SOP_INVERT:    sten_op = ~value;
        TN_SOP_INCR_WRAP: sten_op = value + 8'd1;
        default:          sten_op = value - 8'd1;
      endcase
    end
  endfunction

  // face fields
  wire [ 2:0] sten_fn = face[TN_SF_FUNC+:3];
  wire [ 2:0] sfail_op = face[TN_SF_SFAIL+:3];
  wire [ 2:0] zfail_op = face[TN_SF_ZFAIL+:3];
  wire [ 2:0] zpass_op = face[TN_SF_ZPASS+:3];
  wire [ 7:0] sten_ref = face[TN_SF_REF+:8];
  wire [ 7:0] sten_rmask = face[TN_SF_RMASK+:8];
  wire [ 7:0] sten_wmask = face[TN_SF_WMASK+:8];

  // D16 keeps no stencil, so the stencil test is off there
  wire        is_d16 = (depth_fmt == TN_ZFMT_D16);
  wire        sten_on = sten_en & ~is_d16;

  // depth compare
  wire [23:0] stored_z = is_d16 ? {8'd0, stored[15:0]} : stored[23:0];
  wire [23:0] new_z = is_d16 ? {8'd0, sample_z[15:0]} : sample_z;
  wire        z_lt = new_z < stored_z;
  wire        z_eq = new_z == stored_z;
  wire        z_ok = ~depth_en | cmp_true(depth_fn, z_lt, z_eq);

  // stencil compare
  wire [ 7:0] stored_s = stored[31:24];
  wire [ 7:0] ref_masked = sten_ref & sten_rmask;
  wire [ 7:0] stored_masked = stored_s & sten_rmask;
  wire        s_lt = ref_masked < stored_masked;
  wire        s_eq = ref_masked == stored_masked;
  wire        s_ok = ~sten_on | cmp_true(sten_fn, s_lt, s_eq);

  // stencil update candidates
  wire [ 7:0] sfail_value = sten_op(sfail_op, stored_s, sten_ref);
  wire [ 7:0] zfail_value = sten_op(zfail_op, stored_s, sten_ref);
  wire [ 7:0] zpass_value = sten_op(zpass_op, stored_s, sten_ref);
  wire [ 7:0] op_value = !s_ok ? sfail_value : (!z_ok ? zfail_value : zpass_value);
  wire [ 7:0] new_s = (stored_s & ~sten_wmask) | (op_value & sten_wmask);

  // lane result
  wire        lane_pass = lane_en & s_ok & z_ok;
  wire        z_write = lane_pass & depth_en & depth_wr;
  wire [ 7:0] s_out = (lane_en & sten_on) ? new_s : stored_s;

  assign pass = lane_pass;
  assign result = is_d16 ?
      {stored[31:16], z_write ? sample_z[15:0] : stored[15:0]} :
      {s_out, z_write ? sample_z : stored[23:0]};

endmodule
