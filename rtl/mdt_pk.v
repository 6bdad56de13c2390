// ============================================================================
// mdt_pk.v : peak detection, interpolation and echo records
// ============================================================================

module mdt_pk (
    clk,
    rst_n,
    fiv_valid,
    fiv_data,
    fiv_sb,
    pil_info_valid,
    pil_info,
    fir_info_valid,
    fir_info,
    ffw_gain_valid,
    ffw_gain,
    sch_snap,
    pk_rec_valid,
    pk_rec_data,
    pk_rec_last
);

  parameter MAX_BINS = 2048;

  `include "mdt_defs.vh"

  localparam DW = MDT_DATA_W;
  localparam LAG_W = MDT_BIN_W;
  localparam MEAN_W = 28;
  localparam ROOT_W = 14;
  localparam SHIFT_W = 6;
  localparam FLOOR_W = 28;
  localparam SEG_W = 4;
  localparam WIN_W = MDT_TLEN_W;
  localparam ENTRY_W = DW + ROOT_W;
  localparam FLAGS_W = 4;

  // Shared divider: ratios, interpolation offsets and SNR
  localparam DIVIDEND_W = 36;
  localparam DIVISOR_W = 28;
  localparam QUOTIENT_W = 28;
  localparam RATIO_W = 28;
  localparam DIV_TAG_W = 2;
  localparam [DIV_TAG_W-1:0] TAG_RATIO = 2'b01;

  input wire clk;
  input wire rst_n;
  input wire fiv_valid;
  input wire [DW-1:0] fiv_data;
  input wire [MDT_SB_W-1:0] fiv_sb;
  input wire pil_info_valid;
  input wire [MDT_PINFO_W-1:0] pil_info;
  input wire fir_info_valid;
  input wire [MDT_FINFO_W-1:0] fir_info;
  input wire ffw_gain_valid;
  input wire [MDT_GAIN_W-1:0] ffw_gain;
  input wire [2*MDT_SNAP_W-1:0] sch_snap;
  output wire pk_rec_valid;
  output wire [MDT_REC_W-1:0] pk_rec_data;
  output wire pk_rec_last;

  // --------------------------------------------------------------------------
  // Local reset stage
  // --------------------------------------------------------------------------
  wire pk_rst_n;

  mdt_rst_stage u_rst_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_stage_n(pk_rst_n)
  );

  // ==========================================================================
  // Threshold engine
  // ==========================================================================
  wire pk_release;
  wire pk_release_bank;
  wire pk_rd_en;
  wire [SEG_W:0] pk_rd_addr;
  wire [ENTRY_W-1:0] thr_rd_data;
  wire [1:0] thr_ready;
  wire [2*MEAN_W-1:0] thr_mean;
  wire [2*ROOT_W-1:0] thr_root;
  wire [2*SHIFT_W-1:0] thr_shift;
  wire [2*FLOOR_W-1:0] thr_floor;
  wire [2*MDT_GAIN_W-1:0] thr_gain;
  wire [2*WIN_W-1:0] thr_win;
  wire [2*WIN_W-1:0] thr_len;
  wire [2*MDT_BIN_W-1:0] thr_first_dead;
  wire [2*FLAGS_W-1:0] thr_flags;
  wire [2*MDT_CHAN_W-1:0] thr_chan;
  wire thr_pil_overflow;
  wire thr_fir_overflow;
  wire thr_gain_overflow;
  wire thr_div_req;
  wire [RATIO_W-1:0] thr_div_dividend;
  wire [MDT_CNT_W-1:0] thr_div_divisor;
  wire pk_thr_grant;
  wire pk_div_out_valid;
  wire [DIV_TAG_W-1:0] pk_div_out_tag;
  wire [QUOTIENT_W-1:0] pk_div_quotient;

  mdt_pk_thr u_thr (
      .clk                (clk),
      .rst_n              (pk_rst_n),
      .pil_info_valid     (pil_info_valid),
      .pil_info           (pil_info),
      .fir_info_valid     (fir_info_valid),
      .fir_info           (fir_info),
      .ffw_gain_valid     (ffw_gain_valid),
      .ffw_gain           (ffw_gain),
      .sch_snap           (sch_snap),
      .pk_div_grant       (pk_thr_grant),
      .pk_div_out_valid   (pk_div_out_valid),
      .pk_div_out_ratio   (pk_div_out_tag == TAG_RATIO),
      .pk_div_quotient    (pk_div_quotient),
      .thr_div_req        (thr_div_req),
      .thr_div_dividend   (thr_div_dividend),
      .thr_div_divisor    (thr_div_divisor),
      .pk_thr_release     (pk_release),
      .pk_thr_release_bank(pk_release_bank),
      .pk_thr_rd_en       (pk_rd_en),
      .pk_thr_rd_addr     (pk_rd_addr),
      .thr_rd_data        (thr_rd_data),
      .thr_ready          (thr_ready),
      .thr_mean           (thr_mean),
      .thr_root           (thr_root),
      .thr_shift          (thr_shift),
      .thr_floor          (thr_floor),
      .thr_gain           (thr_gain),
      .thr_win            (thr_win),
      .thr_len            (thr_len),
      .thr_first_dead     (thr_first_dead),
      .thr_flags          (thr_flags),
      .thr_chan           (thr_chan),
      .thr_pil_overflow   (thr_pil_overflow),
      .thr_fir_overflow   (thr_fir_overflow),
      .thr_gain_overflow  (thr_gain_overflow)
  );

  // ==========================================================================
  // Lag tests and separation
  // ==========================================================================
  wire pk_emit_valid;
  wire pk_emit_echo;
  wire pk_emit_last;
  wire pk_emit_end;
  wire [1:0] pk_emit_index;
  wire [LAG_W-1:0] pk_emit_lag;
  wire [DW-1:0] pk_emit_a;
  wire [DW-1:0] pk_emit_c;
  wire [DW-1:0] pk_emit_b;
  wire pk_emit_edge;
  wire [ROOT_W-1:0] pk_emit_factor;
  wire pk_emit_bank;
  wire [MDT_CHAN_W-1:0] pk_emit_chan;
  wire pk_emit_snap;
  wire pk_emit_asat;

  mdt_pk_cand u_cand (
      .clk           (clk),
      .rst_n         (pk_rst_n),
      .fiv_valid     (fiv_valid),
      .fiv_data      (fiv_data),
      .fiv_sb        (fiv_sb),
      .sch_snap      (sch_snap),
      .thr_rd_data   (thr_rd_data),
      .thr_win       (thr_win),
      .thr_len       (thr_len),
      .thr_first_dead(thr_first_dead),
      .thr_flags     (thr_flags),
      .pk_thr_rd_en  (pk_rd_en),
      .pk_thr_rd_addr(pk_rd_addr),
      .pk_emit_valid (pk_emit_valid),
      .pk_emit_echo  (pk_emit_echo),
      .pk_emit_last  (pk_emit_last),
      .pk_emit_end   (pk_emit_end),
      .pk_emit_index (pk_emit_index),
      .pk_emit_lag   (pk_emit_lag),
      .pk_emit_a     (pk_emit_a),
      .pk_emit_c     (pk_emit_c),
      .pk_emit_b     (pk_emit_b),
      .pk_emit_edge  (pk_emit_edge),
      .pk_emit_factor(pk_emit_factor),
      .pk_emit_bank  (pk_emit_bank),
      .pk_emit_chan  (pk_emit_chan),
      .pk_emit_snap  (pk_emit_snap),
      .pk_emit_asat  (pk_emit_asat)
  );

  // ==========================================================================
  // Records
  // ==========================================================================
  wire rec_div_req;
  wire rec_div_snr;
  wire [DIVIDEND_W-1:0] rec_div_dividend;
  wire [DIVISOR_W-1:0] rec_div_divisor;

  mdt_pk_rec u_rec (
      .clk             (clk),
      .rst_n           (pk_rst_n),
      .pk_emit_valid   (pk_emit_valid),
      .pk_emit_echo    (pk_emit_echo),
      .pk_emit_last    (pk_emit_last),
      .pk_emit_end     (pk_emit_end),
      .pk_emit_index   (pk_emit_index),
      .pk_emit_lag     (pk_emit_lag),
      .pk_emit_a       (pk_emit_a),
      .pk_emit_c       (pk_emit_c),
      .pk_emit_b       (pk_emit_b),
      .pk_emit_edge    (pk_emit_edge),
      .pk_emit_factor  (pk_emit_factor),
      .pk_emit_bank    (pk_emit_bank),
      .pk_emit_chan    (pk_emit_chan),
      .pk_emit_snap    (pk_emit_snap),
      .pk_emit_asat    (pk_emit_asat),
      .thr_mean        (thr_mean),
      .thr_root        (thr_root),
      .thr_shift       (thr_shift),
      .thr_floor       (thr_floor),
      .thr_gain        (thr_gain),
      .thr_flags       (thr_flags),
      .sch_snap        (sch_snap),
      .pk_div_out_valid(pk_div_out_valid),
      .pk_div_out_tag  (pk_div_out_tag),
      .pk_div_quotient (pk_div_quotient),
      .rec_div_req     (rec_div_req),
      .rec_div_snr     (rec_div_snr),
      .rec_div_dividend(rec_div_dividend),
      .rec_div_divisor (rec_div_divisor),
      .pk_release      (pk_release),
      .pk_release_bank (pk_release_bank),
      .pk_rec_valid    (pk_rec_valid),
      .pk_rec_data     (pk_rec_data),
      .pk_rec_last     (pk_rec_last)
  );

  // ==========================================================================
  // Shared divider
  // ==========================================================================
  // Records come first. A channel takes at most eight slots in one burst
  // after its last sample, and the ratios can wait that long.
  assign pk_thr_grant = thr_div_req && !rec_div_req;

  wire pk_div_in_valid = rec_div_req || thr_div_req;
  wire [DIVIDEND_W-1:0] pk_div_dividend = rec_div_req ? rec_div_dividend
                                                      : {{(DIVIDEND_W - RATIO_W) {1'b0}}, thr_div_dividend};
  wire [DIVISOR_W-1:0] pk_div_divisor = rec_div_req ? rec_div_divisor
                                                    : {{(DIVISOR_W - MDT_CNT_W) {1'b0}}, thr_div_divisor};
  wire [DIV_TAG_W-1:0] pk_div_in_tag = rec_div_req ? {1'b1, rec_div_snr} : TAG_RATIO;

  mdt_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(QUOTIENT_W),
      .TAG_W     (DIV_TAG_W)
  ) u_div (
      .clk          (clk),
      .rst_n        (pk_rst_n),
      .div_in_valid (pk_div_in_valid),
      .div_dividend (pk_div_dividend),
      .div_divisor  (pk_div_divisor),
      .div_in_tag   (pk_div_in_tag),
      .div_out_valid(pk_div_out_valid),
      .div_quotient (pk_div_quotient),
      .div_remainder(),
      .div_out_tag  (pk_div_out_tag)
  );

endmodule
