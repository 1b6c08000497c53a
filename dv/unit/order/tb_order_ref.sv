// Serial reference for tn_order: shader colors, sample depth and blend

package tb_order_ref;

  localparam int FMT_RGBA8 = 0;
  localparam int FMT_RGB10A2 = 1;
  localparam int FMT_RGB565 = 2;

  // shader model colors, as in the Verification document
  function automatic logic [31:0] shade_hash(logic [31:0] handle, int px, int py, int chan);
    logic [31:0] v;
    v = handle ^ (32'(px) * 32'h85EBCA77) ^ (32'(py) * 32'hC2B2AE3D) ^ (32'(chan) * 32'h27D4EB2F);
    return v * 32'h9E3779B1;
  endfunction

  function automatic logic [159:0] shade_color(logic [31:0] handle, int x, int y);
    logic [159:0] color;
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        color[40*p+10*c+:10] = shade_hash(handle, x + (p & 1), y + (p >> 1), c) [31:22];
      end
    end
    return color;
  endfunction

  function automatic logic [3:0] shade_discard(logic [31:0] handle, int x, int y);
    logic [3:0] discard;
    for (int p = 0; p < 4; p++) begin
      discard[p] = handle[31] &&
          (shade_hash(handle, x + (p & 1), y + (p >> 1), 4) [31:30] == 2'b00);
    end
    return discard;
  endfunction

  // general-purpose mixer for test data
  function automatic logic [31:0] mix(logic [31:0] a);
    a = a ^ (a >> 16);
    a = a * 32'h7FEB352D;
    a = a ^ (a >> 15);
    a = a * 32'h846CA68B;
    a = a ^ (a >> 16);
    return a;
  endfunction

  // sample depth from the plane value at the quad corner
  function automatic logic [23:0] sample_depth(longint zq, longint gx, longint gy, bit msaa4,
                                               int pixel, int sample, bit d16);
    int off_x[4] = '{96, 224, 32, 160};
    int off_y[4] = '{32, 96, 160, 224};
    longint dx;
    longint dy;
    longint plane;
    longint z;
    dx = 256 * (pixel & 1) + (msaa4 ? off_x[sample] : 128);
    dy = 256 * (pixel >> 1) + (msaa4 ? off_y[sample] : 128);
    // The plane is kept modulo 2^43. Values near 2^42 never belong to a covered sample, so
    // the rounding half is added before the wrap, as the hardware does.
    plane = zq + gx * (dx / 32) + gy * (dy / 32) + (64'sd1 <<< 17);
    plane = (plane <<< 21) >>> 21;
    z = plane >>> 18;
    if (z < 0) z = 0;
    if (d16) z = z >> 8;
    return 24'(z);
  endfunction

  // stand-in depth result, a fixed function of the request
  function automatic logic [3:0] depth_pass(logic [7:0] word, logic [3:0] mask, logic [95:0] depth);
    logic [3:0] pass;
    for (int l = 0; l < 4; l++) begin
      pass[l] = mask[l] && (mix({depth[24*l+:24], word} ^ 32'(l)) % 4 != 0);
    end
    return pass;
  endfunction

  // blend, one channel at a time
  function automatic int chan_width(int fmt, int chan);
    case (fmt)
      FMT_RGB10A2: return (chan == 3) ? 2 : 10;
      FMT_RGB565:  return (chan == 0) ? 5 : (chan == 1) ? 6 : (chan == 2) ? 5 : 0;
      default:     return 8;
    endcase
  endfunction

  function automatic int get_chan(int fmt, logic [31:0] slot, int chan);
    case (fmt)
      FMT_RGB10A2: return (chan == 3) ? int'(slot[31:30]) : int'(slot[10*chan+:10]);
      FMT_RGB565: begin
        case (chan)
          0:       return int'(slot[15:11]);
          1:       return int'(slot[10:5]);
          2:       return int'(slot[4:0]);
          default: return 0;
        endcase
      end
      default:     return int'(slot[8*chan+:8]);
    endcase
  endfunction

  function automatic logic [31:0] put_chan(int fmt, logic [31:0] slot, int chan, int value);
    case (fmt)
      FMT_RGB10A2: begin
        if (chan == 3) slot[31:30] = 2'(value);
        else slot[10*chan+:10] = 10'(value);
      end
      FMT_RGB565: begin
        case (chan)
          0: slot[15:11] = 5'(value);
          1: slot[10:5] = 6'(value);
          2: slot[4:0] = 5'(value);
          default: ;
        endcase
      end
      default: slot[8*chan+:8] = 8'(value);
    endcase
    return slot;
  endfunction

  function automatic int mul(int x, int f, int n);
    int t;
    t = x * f + (1 << (n - 1));
    return (t + (t >> n)) >> n;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // one pixel: 40-bit source, 32-bit destination slot, 152 draw-state bits
  function automatic logic [31:0] blend_pixel(int fmt, logic [39:0] src10, logic [31:0] dst_slot,
                                              logic [255:0] state);
    logic [31:0] out;
    int n;
    int one;
    int s;
    int d;
    int sa;
    int da;
    int c;
    int ca;
    int code_s;
    int code_d;
    int op;
    int fs;
    int fd;
    int sp;
    int dp;
    int r;
    int codes[2];
    int facs[2];
    out = dst_slot;
    for (int k = 0; k < 4; k++) begin
      n = chan_width(fmt, k);
      if (n == 0) continue;
      one = (1 << n) - 1;
      s   = int'(src10[10*k+:10]) >> (10 - n);
      sa  = int'(src10[39:30]) >> (10 - n);
      c   = int'(state[112+10*k+:10]) >> (10 - n);
      ca  = int'(state[142+:10]) >> (10 - n);
      d   = get_chan(fmt, dst_slot, k);
      case (fmt)
        FMT_RGB10A2: da = (n == 2) ? int'(dst_slot[31:30]) : int'(dst_slot[31:30]) * one / 3;
        FMT_RGB565:  da = one;
        default:     da = int'(dst_slot[31:24]);
      endcase
      code_s = (k == 3) ? int'(state[104:101]) : int'(state[93:90]);
      code_d = (k == 3) ? int'(state[108:105]) : int'(state[97:94]);
      op = (k == 3) ? int'(state[111:109]) : int'(state[100:98]);
      codes[0] = code_s;
      codes[1] = code_d;
      foreach (codes[i]) begin
        case (codes[i])
          1: facs[i] = one;
          2: facs[i] = s;
          3: facs[i] = one - s;
          4: facs[i] = d;
          5: facs[i] = one - d;
          6: facs[i] = sa;
          7: facs[i] = one - sa;
          8: facs[i] = da;
          9: facs[i] = one - da;
          10: facs[i] = c;
          11: facs[i] = one - c;
          12: facs[i] = ca;
          13: facs[i] = one - ca;
          14: facs[i] = (k == 3) ? one : min2(sa, one - da);
          default: facs[i] = 0;
        endcase
      end
      fs = facs[0];
      fd = facs[1];
      sp = mul(s, fs, n);
      dp = mul(d, fd, n);
      if (!state[13]) begin
        r = s;
      end else begin
        case (op)
          1: r = max2(sp - dp, 0);
          2: r = max2(dp - sp, 0);
          3: r = min2(s, d);
          4: r = max2(s, d);
          default: r = min2(sp + dp, one);
        endcase
      end
      if (state[14+k]) out = put_chan(fmt, out, k, r);
    end
    return out;
  endfunction

  // bits of a slot that the format defines
  function automatic logic [31:0] slot_bits(int fmt);
    return (fmt == FMT_RGB565) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
  endfunction

endpackage
