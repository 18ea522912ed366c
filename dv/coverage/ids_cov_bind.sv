// ============================================================================
// ids_cov_bind.sv : coverage writer bound into every test top
// ============================================================================

// A bind whose target is absent from a build is ignored, so one list
// serves the harness and every unit test. The engine, context
// initialization and threshold tests take the module itself as their top.
bind ids_top ids_cov_dump u_cov_dump ();
bind ids_axi_tb ids_cov_dump u_cov_dump ();
bind ids_bsr_tb ids_cov_dump u_cov_dump ();
bind ids_cabac_tb ids_cov_dump u_cov_dump ();
bind ids_cabac_engine ids_cov_dump u_cov_dump ();
bind ids_cabac_init ids_cov_dump u_cov_dump ();
bind tb_cavlc_top ids_cov_dump u_cov_dump ();
bind ids_cmd_tb ids_cov_dump u_cov_dump ();
bind tb_dbf ids_cov_dump u_cov_dump ();
bind ids_dbf_thresh ids_cov_dump u_cov_dump ();
bind tb_ipr ids_cov_dump u_cov_dump ();
bind tb_itq_top ids_cov_dump u_cov_dump ();
bind ids_mbp_tb ids_cov_dump u_cov_dump ();
bind ids_mci_tb ids_cov_dump u_cov_dump ();
bind ids_ref_tb ids_cov_dump u_cov_dump ();
