// ============================================================================
// mdt_lane_model_hist.svh : history value of one live FIRST_PHOTON bin
// ============================================================================

// ----------------------------------------------------------------------------
// Segment and octave tables, regenerated from their formulas
// ----------------------------------------------------------------------------
longint lm_hist_base[64];
longint lm_hist_slope[64];
longint lm_hist_curve[64];
longint lm_hist_cubic[64];
longint lm_hist_oct[12];
bit lm_hist_ready = 0;

function automatic void lm_hist_tables_init();
  longint d;
  if (lm_hist_ready) return;
  for (int i = 0; i < 64; i++) begin
    d = 4096 + 64 * i + 31;
    lm_hist_base[i] = longint'($floor((2.0 ** 32) * $ln(real'(d) / 4096.0) + 0.5));
    lm_hist_slope[i] = ((longint'(1) << 37) + d) / (2 * d);
    lm_hist_curve[i] = ((longint'(1) << 41) + d * d) / (2 * d * d);
    lm_hist_cubic[i] = ((longint'(1) << 47) + 3 * d * d * d) / (6 * d * d * d);
  end
  for (int k = 0; k < 12; k++)
  lm_hist_oct[k] = longint'($floor((2.0 ** 38) * real'(k) * $ln(2.0) + 0.5));
  lm_hist_ready = 1;
endfunction

function automatic int lm_hist_msb(longint value);
  int result = 0;
  for (int b = 0; b < 63; b++) if (value[b]) result = b;
  return result;
endfunction

// ln(1 + m/2048) in 2^-38 units, m the 11-bit mantissa fraction
function automatic longint lm_hist_mantissa_log(longint m);
  longint i, g;
  i = m >> 5;
  g = 2 * (m % 32) - 31;
  return (lm_hist_base[i] << 6) + ((lm_hist_slope[i] * g) <<< 2) -
      ((lm_hist_curve[i] * g * g) >>> 3) + ((lm_hist_cubic[i] * g * g * g) >>> 8);
endfunction

// ----------------------------------------------------------------------------
// Proposed history value of a live bin, h counts, e = D - h, S shots
// ----------------------------------------------------------------------------
// No RTL computes this value. It was written for a pile-up datapath that is
// not built, and it stays here as the definition of the proposed value.
function automatic longint lm_coates_hist(longint h, longint e, longint shots);
  longint d, md, me, diff, c, top;
  int kd, ke, shift;
  lm_hist_tables_init();
  d = h + e;
  kd = lm_hist_msb(d);
  ke = lm_hist_msb(e);
  md = (d << (11 - kd)) % 2048;
  me = (e << (11 - ke)) % 2048;
  diff = lm_hist_oct[kd-ke] + lm_hist_mantissa_log(md) - lm_hist_mantissa_log(me);
  shift = 34 - LM_HIST_F;
  c = (shots * diff + (longint'(1) << (shift - 1))) >>> shift;
  top = (longint'(1) << LM_HIST_W) - 1;
  return (c > top) ? top : c;
endfunction
