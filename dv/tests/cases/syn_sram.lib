library (syn_report_case) {
  area_unit : "1um2" ;
  cell (RM_IHPSG13_1P_64x64_c2_bm_bist) {
    area : 50489.1328 ;
  }
}
