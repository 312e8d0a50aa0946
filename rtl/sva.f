rtl/sva/nrv_dec_core_sva.sv
rtl/sva/nrv_dec_input_sva.sv
rtl/sva/nrv_dec_output_sva.sv
rtl/sva/nrv_dec_scoreboard_sva.sv
rtl/sva/nrv_dec_stream_props_sva.sv
rtl/sva/nrv_dispatch_sva.sv
rtl/sva/nrv_dma_rd_chan_sva.sv
rtl/sva/nrv_dma_sva.sv
rtl/sva/nrv_dma_wr_chan_sva.sv
rtl/sva/nrv_enc_path_sva.sv
rtl/sva/nrv_fifo_sva.sv
rtl/sva/nrv_harq_combine_sva.sv
rtl/sva/nrv_harq_compress_sva.sv
rtl/sva/nrv_harq_expand_sva.sv
rtl/sva/nrv_hs_checker.sv
rtl/sva/nrv_iter_pool_sva.sv
rtl/sva/nrv_job_queue_sva.sv
rtl/sva/nrv_job_queue_record_sva.sv
rtl/sva/nrv_ldpc_encoder_sva.sv
rtl/sva/nrv_rate_match_sva.sv
rtl/sva/nrv_rate_recover_sva.sv
rtl/sva/nrv_rate_recover_gather_sva.sv
rtl/sva/nrv_rate_recover_update_sva.sv
rtl/sva/nrv_rate_recover_drain_sva.sv
rtl/sva/nrv_reassembly_sva.sv
rtl/sva/nrv_seg_tx_sva.sv
rtl/sva/nrv_tb_params_sva.sv
rtl/sva/nrv_cover_dispatch.sv
rtl/sva/nrv_cover_harq_fmt.sv
rtl/sva/nrv_cover_dma.sv
rtl/sva/nrv_cover_dma_burst.sv
rtl/sva/nrv_cover_job_queue.sv
rtl/sva/nrv_cover_rate_recover.sv
rtl/sva/nrv_sys_shell_sva.sv
rtl/sva/nrv_regfile_sva.sv
rtl/sva/nrv_dec_path_sva.sv
