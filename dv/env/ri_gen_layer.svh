// ri_gen_layer: constrained-random compute layer shapes. Scalars only are randomized (one
// randomize() call per layer); tensors, weights and parameters are filled afterwards with
// $urandom. Fields set to a value >= 0 in the fix_* knobs pin that parameter.
class ri_gen_layer;
  rand int mode;
  rand int kh;
  rand int kw;
  rand int stride;
  rand int dil;
  rand int pad;
  rand int in_h;
  rand int in_w;
  rand int in_c;
  rand int out_c;
  rand int act;
  rand int pix_extra;   // in_pix_pitch - Cp
  rand int pad_value;
  // knobs
  int fix_mode = -1;
  int fix_k = -1;
  int fix_stride = -1;
  int fix_dil = -1;
  int fix_pad = -1;
  int max_hw = 10;
  int max_c = 80;
  int max_m = 40;
  int max_macs = 400000;

  constraint c_mode {
    mode inside {[0:2]};
    fix_mode >= 0 -> mode == fix_mode;
  }
  constraint c_kernel {
    kh inside {[1:7]};
    kw inside {[1:7]};
    stride inside {[1:2]};
    dil inside {[1:3]};
    pad inside {[0:3]};
    fix_k >= 0 -> (kh == fix_k && kw == fix_k);
    fix_stride >= 0 -> stride == fix_stride;
    fix_dil >= 0 -> dil == fix_dil;
    fix_pad >= 0 -> pad == fix_pad;
    mode == 0 -> (kh == 1 && kw == 1 && stride == 1 && dil == 1 && pad == 0);
    pad <= (dil * (kh - 1) + 1) / 2 + 1;
    pad <= (dil * (kw - 1) + 1) / 2 + 1;
  }
  constraint c_shape {
    in_h inside {[1:max_hw]};
    in_w inside {[1:max_hw]};
    in_c inside {[1:max_c]};
    out_c inside {[1:max_m]};
    mode == 2 -> out_c == in_c;
    in_h + 2 * pad >= dil * (kh - 1) + 1;
    in_w + 2 * pad >= dil * (kw - 1) + 1;
    pix_extra inside {[0:8]};
    act inside {[0:2]};
    pad_value inside {[-128:127]};
  }

  // Builds the layer (descriptor fields other than addresses) after randomize().
  function ri_layer make();
    ri_layer l = new();
    l.mode = mode;
    l.kh = kh;
    l.kw = kw;
    l.stride = stride;
    l.dil = dil;
    l.pad_top = pad;
    l.pad_left = pad;
    l.in_h = in_h;
    l.in_w = in_w;
    l.in_c = in_c;
    l.out_c = out_c;
    l.out_h = ri_layer::out_dim(in_h, pad, dil, kh, stride);
    l.out_w = ri_layer::out_dim(in_w, pad, dil, kw, stride);
    l.in_pix_pitch = l.cp() + pix_extra;
    l.in_row_pitch = l.in_pix_pitch * in_w + (pix_extra % 3) * 4;
    l.out_pix_pitch = out_c + (pix_extra % 4);
    l.out_row_pitch = l.out_pix_pitch * l.out_w + (pix_extra % 2) * 8;
    l.act = act;
    l.pad_value = pad_value & 8'hFF;
    return l;
  endfunction

  function bit draw(output ri_layer l);
    for (int tries = 0; tries < 20; tries++) begin
      if (!this.randomize()) begin
        ri_log::error("ri_gen_layer: randomize() failed");
        return 0;
      end
      l = make();
      if (longint'(l.pixels()) * l.out_c * l.kdim() <= max_macs) return 1;
    end
    return 1;
  endfunction
endclass
