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
  int     data        [];
  bit     asat        [];
endclass

typedef struct {
  longint mean;
  longint root;
  int     shift;
  int     factor[16];
  longint sigma[16];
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

function automatic int m_popcount(int value, int bits);
  int count = 0;
  for (int i = 0; i < bits; i++) count += (value >> i) & 1;
  return count;
endfunction

// ----------------------------------------------------------------------------
// Gain exponent and thresholds
// ----------------------------------------------------------------------------
function automatic int m_gain_exp(pk_snap_t snap);
  int n = 8 + snap.size;
  int mask = (1 << n) - 1;
  if (!snap.coded) return -snap.fshift;
  return n - 2 * m_popcount(snap.sfwd & mask, 11) - snap.xshift - m_popcount(snap.sinv & mask, 11);
endfunction

function automatic pk_thr_t m_thresholds(pk_snap_t snap, pk_job job);
  pk_thr_t result;
  int e = m_gain_exp(snap);
  longint m = job.bg * job.w1;
  longint unsigned p = longint'(job.bg) * longint'(job.w2);
  int x = 0;
  result.mean = m_sat_signed(m_scale(m, e + 4), 36);
  while (p >= (64'd1 << (28 + 2 * x))) x++;
  result.root  = m_isqrt(p >> (2 * x));
  result.shift = x + e;
  for (int s = 0; s < 16; s++) begin
    longint ratio;
    longint product;
    longint sigma;
    longint total;
    if (job.dseg[s] == 0) ratio = (64'd1 << 28) - 1;
    else ratio = (longint'(snap.shots) << 16) / job.dseg[s];
    result.factor[s] = int'(m_isqrt(ratio));
    product = result.root * result.factor[s];
    sigma = m_scale(product, result.shift);
    if (sigma > 64'hFFFF_FFFF) sigma = 64'hFFFF_FFFF;
    result.sigma[s] = sigma;
    total = result.mean + ((longint'(snap.pkk) * sigma) >>> 4);
    result.thr[s] = int'(m_sat_signed(total >>> 8, 18));
  end
  return result;
endfunction

// ----------------------------------------------------------------------------
// Records of one channel
// ----------------------------------------------------------------------------
function automatic bit [127:0] m_pack(bit echo, int chan, int index, bit [7:0] flags, int frame,
                                      int snr, int range_value, int amp);
  bit [127:0] rec = '0;
  rec[3:0]    = echo ? 4'h1 : 4'h2;
  rec[7:4]    = chan[3:0];
  rec[9:8]    = index[1:0];
  rec[19:12]  = flags;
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
  int echoes[$];
  int pend = -1;
  int count = 0;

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

  // separation, stream order
  foreach (cand[i]) begin
    int k = cand[i];
    if (count == 4) continue;
    if (pend < 0) pend = k;
    else if (k - pend < snap.pksep) begin
      if (job.data[k] > job.data[pend]) pend = k;
    end else begin
      echoes.push_back(pend);
      count++;
      pend = (count < 4) ? k : -1;
    end
  end
  if (pend >= 0 && count < 4) echoes.push_back(pend);

  if (echoes.size() == 0) begin
    pk_rec_t rec;
    rec.data = m_pack(0, job.chan, 0, flags, snap.frame, 0, 0, 0);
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
    sigma = thr.sigma[seg];
    num   = 256 * longint'(job.data[k]) - thr.mean;
    if (num <= 0) snr = 0;
    else if (num >= 256 * sigma) snr = 65535;
    else snr = int'((256 * num) / sigma);
    rflags[0] = at_edge;
    rec.data  = m_pack(1, job.chan, i, rflags, snap.frame, snr, 256 * k + offset, job.data[k]);
    rec.last  = (i == echoes.size() - 1);
    out.push_back(rec);
  end
endfunction
