// ============================================================================
// tb_mdt_fir_cases.svh : mdt_fir test cases
// ============================================================================

task automatic case_random();
  gap_percent = 20;
  for (int frame = 0; frame < 12; frame++) begin
    int slot, n;
    slot = frame % 2;
    n = 256 << (frame % 3);
    random_taps(2048);
    set_slot(slot, 1'b0, 8 + $urandom_range(12), taps);
    for (int c = 0; c < 4; c++) begin
      random_data(n, (c % 2) ? 65535 : 300);
      send_job(MDT_JOB_DATA, vq, slot, c, 1'b0);
    end
    send_flush(2 * (n - 1) + 16, slot);
  end
endtask

// large values on both sides of every boundary show any mixing
task automatic case_boundary();
  for (int j = 0; j < MDT_TAPS; j++) taps[j] = 2047 - 100 * j;
  set_slot(0, 1'b0, 12, taps);
  for (int c = 0; c < 6; c++) begin
    random_data(256, 10);
    for (int b = 0; b < 16; b++) begin
      vq[b] = 65535 - b;
      vq[255-b] = 60000 + b;
    end
    gap_percent = (c % 2) ? 40 : 0;
    send_job(MDT_JOB_DATA, vq, 0, c, 1'b0);
  end
  send_flush(2 * 255 + 16, 0);
  // template of the next frame directly behind a data job
  random_taps(2047);
  set_slot(1, 1'b0, 10, taps);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 1, 7, 1'b0);
  random_template(256, 32767, 256);
  send_job(MDT_JOB_TPL, vq, 1, 0, 1'b0);
  send_flush(2 * 255 + 16, 1);
endtask

// the last 15 outputs of a job leave only with the following flush
task automatic case_flush();
  int held_outputs;
  random_taps(1000);
  set_slot(0, 1'b0, 6, taps);
  random_data(512, 4095);
  send_job(MDT_JOB_DATA, vq, 0, 3, 1'b0);
  repeat (40) @(posedge clk);
  if (exp_out.size() != 0) fail("outputs pending without a following sample");
  held_outputs = outputs;
  if (held_outputs != 512 - LOOKAHEAD)
    fail($sformatf("%0d outputs before the flush", held_outputs));
  send_flush(16, 0);
  repeat (40) @(posedge clk);
  if (outputs != 512 + 1) fail($sformatf("%0d outputs after a 16-sample flush", outputs));
  send_flush(2 * 511 + 16, 0);
endtask

task automatic case_sat();
  for (int j = 0; j < MDT_TAPS; j++) taps[j] = (j % 2) ? -2048 : 2047;
  set_slot(0, 1'b0, 0, taps);
  for (int c = 0; c < 3; c++) begin
    random_data(256, 65535);
    if (c == 1) begin
      for (int b = 0; b < 256; b++) vq[b] = (b < 100) ? 0 : 65535;
    end
    send_job(MDT_JOB_DATA, vq, 0, c, c == 2);
  end
  send_flush(2 * 255 + 16, 0);
  for (int j = 0; j < MDT_TAPS; j++) taps[j] = -2048;
  set_slot(1, 1'b0, 31, taps);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 1, 9, 1'b0);
  send_flush(2 * 255 + 16, 1);
  for (int j = 0; j < MDT_TAPS; j++) taps[j] = 2047;
  set_slot(0, 1'b0, 14, taps);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 0, 10, 1'b0);
  send_flush(2 * 255 + 16, 0);
  if (saturated == 0) fail("no saturation met");
endtask

task automatic case_coded();
  gap_percent = 25;
  random_taps(2048);
  set_slot(0, 1'b1, 9, taps);
  random_template(256, 32767, 1024);
  send_job(MDT_JOB_TPL, vq, 0, 0, 1'b0);
  for (int c = 0; c < 4; c++) begin
    random_data(1024, 65535);
    send_job(MDT_JOB_DATA, vq, 0, c, c == 3);
  end
  send_flush(2 * 1023 + 16, 0);
  // PULSE frame behind the CODED one, then CODED again with the stored weights
  random_taps(2048);
  set_slot(1, 1'b0, 11, taps);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 1, 5, 1'b0);
  send_flush(2 * 255 + 16, 1);
  set_slot(0, 1'b1, 0, taps);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 0, 6, 1'b0);
  send_flush(2 * 255 + 16, 0);
endtask

// full-scale alternating samples, the largest squares
function automatic void extreme_template(input int length);
  for (int i = 0; i < length; i++) vq[i] = (i % 2 == 1) ? 32768 : 32767;
endfunction

task automatic case_template();
  int lengths[6];
  int n;
  lengths[0] = 256;
  lengths[1] = 1;
  lengths[2] = 0;
  lengths[3] = 37;
  lengths[4] = 200;
  lengths[5] = 255;
  random_taps(100);
  for (int k = 0; k < 6; k++) begin
    n = 256 << (k % 4);
    set_slot(k % 2, 1'b1, 4, taps);
    random_template(lengths[k], (k == 3) ? 32768 : 1 + $urandom_range(32766), n);
    if (k == 3) extreme_template(37);
    send_job(MDT_JOB_TPL, vq, k % 2, 0, 1'b0);
    random_data(n, 65535);
    send_job(MDT_JOB_DATA, vq, k % 2, k, 1'b0);
    send_job(MDT_JOB_DATA, vq, k % 2, k + 1, 1'b0);
    send_flush(2 * (n - 1) + 16, k % 2);
  end
endtask

task automatic case_reset();
  random_taps(2048);
  set_slot(0, 1'b0, 10, taps);
  random_data(256, 65535);
  fork
    send_job(MDT_JOB_DATA, vq, 0, 1, 1'b0);
    begin
      repeat (120) @(posedge clk);
      rst_n <= 1'b0;
    end
  join
  repeat (3) @(posedge clk);
  exp_out.delete();
  hist.delete();
  sticky = 0;
  tw1 = 0;
  tw2 = 0;
  tlen = 0;
  tcmax = 0;
  rst_n <= 1'b1;
  repeat (30) @(posedge clk);
  // CODED weights read zero after reset
  set_slot(1, 1'b1, 0, taps);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 1, 2, 1'b0);
  send_flush(2 * 255 + 16, 1);
  random_data(256, 65535);
  send_job(MDT_JOB_DATA, vq, 0, 3, 1'b0);
  send_flush(2 * 255 + 16, 0);
endtask

// ----------------------------------------------------------------------------
// Job bounds through the filter
// ----------------------------------------------------------------------------
// Jobs down to 21 samples back to back and with gaps, in both modes. A job's
// bounds then enter while the previous job's are still queued. Below 21
// samples the next job's coefficient sums would start before the weights of
// the previous one leave.
task automatic case_scale();
  int lengths[] = '{21, 22, 31, 256, 21, 40, 512, 21, 21, 21};
  random_taps(2048);
  set_slot(0, 1'b0, 10, taps);
  random_taps(2048);
  set_slot(1, 1'b1, 0, taps);
  for (int pass = 0; pass < 4; pass++) begin
    gap_percent = (pass % 2) ? 40 : 0;
    foreach (lengths[k]) begin
      int slot;
      slot = (pass < 2) ? 0 : 1;
      if (k == 3 && slot == 1) begin
        random_template(1 + $urandom_range(255), 1 + $urandom_range(32767), 256);
        send_job(MDT_JOB_TPL, vq, slot, 0, 1'b0);
      end else begin
        random_data(lengths[k], 65535);
        send_job(MDT_JOB_DATA, vq, slot, k, 1'b0);
      end
    end
    send_flush(2 * 255 + 16, pass < 2 ? 0 : 1);
  end
endtask

// largest absolute weight at the extremes of both modes
task automatic case_cmax();
  int sets[5][MDT_TAPS];
  for (int j = 0; j < MDT_TAPS; j++) begin
    sets[0][j] = 0;
    sets[1][j] = (j == 9) ? -2048 : $urandom_range(100);
    sets[2][j] = (j == 0) ? 2047 : -$urandom_range(2047);
    sets[3][j] = (j == 15) ? -1 : 0;
    sets[4][j] = $urandom_range(4095) - 2048;
  end
  for (int k = 0; k < 5; k++) begin
    for (int j = 0; j < MDT_TAPS; j++) taps[j] = sets[k][j];
    set_slot(k % 2, 1'b0, 8, taps);
    random_data(256, 4095);
    send_job(MDT_JOB_DATA, vq, k % 2, k, 1'b0);
    send_flush(2 * 255 + 16, k % 2);
  end
  // CODED: -32,768, 32,767, all zero, one small sample
  for (int k = 0; k < 5; k++) begin
    set_slot(k % 2, 1'b1, 0, taps);
    random_template(256, 1000, 256);
    case (k)
      0: vq[200] = 32768;
      1: vq[3] = 32767;
      2: foreach (vq[b]) vq[b] = 0;
      3: begin
        foreach (vq[b]) vq[b] = 0;
        vq[255] = 65535;
      end
      default: ;
    endcase
    send_job(MDT_JOB_TPL, vq, k % 2, 0, 1'b0);
    random_data(256, 65535);
    send_job(MDT_JOB_DATA, vq, k % 2, k, 1'b0);
    send_flush(2 * 255 + 16, k % 2);
  end
endtask

task automatic run_case(input string name);
  case (name)
    "random": case_random();
    "boundary": case_boundary();
    "flush": case_flush();
    "sat": case_sat();
    "coded": case_coded();
    "template": case_template();
    "reset": case_reset();
    "scale": case_scale();
    "cmax": case_cmax();
    default: fail($sformatf("unknown case %s", name));
  endcase
endtask
