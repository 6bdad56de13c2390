// ============================================================================
// pk_model.svh : peak detection reference model, arithmetic section
// ============================================================================

// ----------------------------------------------------------------------------
// Settings of one frame slot and one channel job
// ----------------------------------------------------------------------------
typedef struct {
  int size;
  bit coded;
  int shots;
  int pkk;
  int pksep;
  int pkmin;
  int sfwd;
  int sinv;
  int xshift;
  int fshift;
  bit notpl;
  int frame;
} pk_snap_t;

class pk_job;
  int     chan;
  int     slot;
  int     frame_index;
  longint bg;
  bit     dead;
  int     first_dead;
  bit     clamp;
  int     clamp_bin;
  bit     nobg;
  bit     hsat;
  int     dseg        [16];
  longint w1;
  longint w2;
  int     len;
  int     cmax;
  int     gain;
  int     data        [];
  bit     asat        [];
endclass

typedef struct {
  int     e;
  longint mean;
  longint root;
  int     shift;
  longint floor;
  int     factor[16];
  longint sigma[16];
  longint den[16];
  int     thr[16];
} pk_thr_t;

typedef struct {
  bit [127:0] data;
  bit         last;
} pk_rec_t;

// ----------------------------------------------------------------------------
// Integer helpers
// ----------------------------------------------------------------------------
function automatic longint m_isqrt(longint unsigned value);
  longint unsigned root = 0;
  longint unsigned bitv = 64'd1 << 62;
  longint unsigned rest = value;
  while (bitv > rest) bitv = bitv >> 2;
  while (bitv != 0) begin
    if (rest >= root + bitv) begin
      rest = rest - (root + bitv);
      root = (root >> 1) + bitv;
    end else begin
      root = root >> 1;
    end
    bitv = bitv >> 2;
  end
  return longint'(root);
endfunction

// floor(value * 2^shift) for a signed value and any shift
function automatic longint m_scale(longint value, int shift);
  if (shift >= 0) return value <<< shift;
  if (shift <= -63) return (value < 0) ? -1 : 0;
  return value >>> (-shift);
endfunction

function automatic longint m_sat_signed(longint value, int width);
  longint hi = (64'sd1 <<< (width - 1)) - 1;
  longint lo = -(64'sd1 <<< (width - 1));
  if (value > hi) return hi;
  if (value < lo) return lo;
  return value;
endfunction

// ----------------------------------------------------------------------------
// Gain exponent and thresholds
// ----------------------------------------------------------------------------
function automatic longint m_sat_unsigned(longint value, int width);
  longint hi = (64'sd1 <<< width) - 1;
  if (value > hi) return hi;
  if (value < 0) return 0;
  return value;
endfunction

// floor(value * 2^shift) saturated to a signed width, for any shift
function automatic longint m_scale_sat(longint value, int shift, int width);
  longint big = (value < 0) ? -(64'sd1 <<< 62) : (64'sd1 <<< 62);
  longint magnitude = (value < 0) ? -value : value;
  if (value == 0) return 0;
  if (shift >= width) return m_sat_signed(big, width);
  if (shift > 0 && magnitude >= (64'sd1 <<< (62 - shift))) return m_sat_signed(big, width);
  return m_sat_signed(m_scale(value, shift), width);
endfunction

function automatic int m_gain_exp(pk_snap_t snap, pk_job job);
  if (!snap.coded) return -snap.fshift;
  return job.gain;
endfunction

function automatic pk_thr_t m_thresholds(pk_snap_t snap, pk_job job);
  pk_thr_t result;
  int e = m_gain_exp(snap, job);
  longint m = job.bg * job.w1;
  longint unsigned p = longint'(job.bg) * longint'(job.w2);
  longint fprod = longint'(snap.pkmin) * longint'(job.cmax);
  longint fint;
  int x = 0;
  result.e = e;
  result.mean = m_scale_sat(m, e + 4, 28);
  while (p >= (64'd1 << (28 + 2 * x))) x++;
  result.root = m_isqrt(p >> (2 * x));
  result.shift = x + e;
  result.floor = m_sat_unsigned(m_scale_sat(fprod, e + 12, 40), 28);
  fint = result.floor >>> 8;
  if (fint > 131071) fint = 131071;
  for (int s = 0; s < 16; s++) begin
    longint ratio;
    longint product;
    longint sigma;
    longint total;
    int t;
    if (job.dseg[s] == 0) ratio = (64'd1 << 28) - 1;
    else ratio = (longint'(snap.shots) << 16) / job.dseg[s];
    result.factor[s] = int'(m_isqrt(ratio));
    product = result.root * result.factor[s];
    sigma = m_sat_unsigned(m_scale_sat(product, result.shift, 40), 28);
    result.sigma[s] = sigma;
    result.den[s] = (result.floor > sigma) ? result.floor : sigma;
    total = result.mean + ((longint'(snap.pkk) * sigma) >>> 4);
    t = int'(m_sat_signed(total >>> 8, 18));
    if (snap.pkmin > 0 && fint > t) t = int'(fint);
    result.thr[s] = t;
  end
  return result;
endfunction

// ----------------------------------------------------------------------------
// Records of one channel
// ----------------------------------------------------------------------------
function automatic bit [127:0] m_pack(bit echo, int chan, int index, bit [7:0] flags, int gain,
                                      int frame, int snr, int range_value, int amp);
  bit [127:0] rec = '0;
  rec[3:0]    = echo ? 4'h1 : 4'h2;
  rec[7:4]    = chan[3:0];
  rec[9:8]    = index[1:0];
  rec[19:12]  = flags;
  rec[27:20]  = echo ? gain[7:0] : 8'd0;
  rec[47:32]  = frame[15:0];
  rec[63:48]  = snr[15:0];
  rec[82:64]  = range_value[18:0];
  rec[113:96] = amp[17:0];
  return rec;
endfunction

function automatic void m_channel(pk_snap_t snap, pk_job job, ref pk_rec_t out[$]);
  int n = 8 + snap.size;
  int nbins = 1 << n;
  int win = snap.coded ? job.len : 16;
  int win_eff = (win == 0) ? 1 : win;
  pk_thr_t thr = m_thresholds(snap, job);
  bit asat = 0;
  bit [7:0] flags = '0;
  int cand[$];
  int survivors[$];
  int echoes[$];

  foreach (job.asat[i]) asat |= job.asat[i];
  flags[1] = job.hsat;
  flags[2] = job.clamp || job.nobg;
  flags[3] = asat && !snap.notpl;
  flags[4] = snap.notpl;
  flags[5] = job.nobg;

  // candidates
  if (!snap.notpl && !job.nobg) begin
    for (int k = 0; k < nbins; k++) begin
      int reach = k + win_eff - 1;
      int seg;
      bit ok;
      if (reach > nbins - 1) reach = nbins - 1;
      seg = reach >> (n - 4);
      ok  = job.data[k] > thr.thr[seg];
      if (k > 0) ok &= job.data[k] >= job.data[k-1];
      if (k < nbins - 1) ok &= job.data[k] > job.data[k+1];
      if (snap.coded && k > nbins - job.len) ok = 0;
      if (job.dead && (k + win_eff >= job.first_dead)) ok = 0;
      if (ok) cand.push_back(k);
    end
  end

  // separation: every pair of candidates closer than SEP removes the smaller,
  // or the later of two equal ones
  foreach (cand[i]) begin
    bit removed = 0;
    foreach (cand[j]) begin
      int distance = cand[i] - cand[j];
      if (i == j) continue;
      if (distance < 0) distance = -distance;
      if (distance >= snap.pksep) continue;
      if (job.data[cand[j]] > job.data[cand[i]]) removed = 1;
      if (job.data[cand[j]] == job.data[cand[i]] && cand[j] < cand[i]) removed = 1;
    end
    if (!removed) survivors.push_back(cand[i]);
  end

  // a survivor is reported when fewer than four others outrank it, being
  // larger, or equal and nearer
  foreach (survivors[i]) begin
    int above = 0;
    foreach (survivors[j]) begin
      if (job.data[survivors[j]] > job.data[survivors[i]]) above++;
      else if (job.data[survivors[j]] == job.data[survivors[i]] && j < i) above++;
    end
    if (above < 4) echoes.push_back(survivors[i]);
  end

  if (echoes.size() == 0) begin
    pk_rec_t rec;
    rec.data = m_pack(0, job.chan, 0, flags, 0, snap.frame, 0, 0, 0);
    rec.last = 1;
    out.push_back(rec);
    return;
  end

  foreach (echoes[i]) begin
    int k = echoes[i];
    int reach = k + win_eff - 1;
    int seg;
    bit at_edge = (k == 0) || (k == nbins - 1) || (!snap.coded && k > nbins - 16);
    int offset = 0;
    longint num;
    longint sigma;
    int snr;
    bit [7:0] rflags = flags;
    pk_rec_t rec;
    if (reach > nbins - 1) reach = nbins - 1;
    seg = reach >> (n - 4);
    if (!at_edge) begin
      longint a = job.data[k-1];
      longint c = job.data[k];
      longint b = job.data[k+1];
      longint u = (b >= a) ? b - a : a - b;
      longint v = 2 * c - a - b;
      longint q = (256 * u + v) / (2 * v);
      offset = (b >= a) ? int'(q) : -int'(q);
    end
    sigma = thr.den[seg];
    num   = 256 * longint'(job.data[k]) - thr.mean;
    if (num <= 0) snr = 0;
    else if (num >= 256 * sigma) snr = 65535;
    else snr = int'((256 * num) / sigma);
    rflags[0] = at_edge;
    rec.data =
        m_pack(1, job.chan, i, rflags, thr.e, snap.frame, snr, 256 * k + offset, job.data[k]);
    rec.last = (i == echoes.size() - 1);
    out.push_back(rec);
  end
endfunction
