-f rtl/core.f
rtl/rx/nrv_dispatch.v
rtl/rx/nrv_harq_combine.v
rtl/rx/nrv_harq_compress.v
rtl/rx/nrv_harq_expand.v
rtl/rx/nrv_iter_pool.v
rtl/rx/nrv_rate_recover.v
rtl/rx/nrv_rate_recover_drain.v
rtl/rx/nrv_rate_recover_gather.v
rtl/rx/nrv_rate_recover_setup.v
rtl/rx/nrv_rate_recover_update.v
rtl/rx/nrv_reassembly.v
rtl/rx/nrv_rx_front.v
rtl/rx/nrv_seg_rx.v
rtl/sys/nrv_dec_path.v
rtl/sys/nrv_dma.v
rtl/sys/nrv_dma_arbiter.v
rtl/sys/nrv_dma_burst.v
rtl/sys/nrv_dma_rd_chan.v
rtl/sys/nrv_dma_wr_chan.v
rtl/sys/nrv_job_queue.v
rtl/sys/nrv_job_queue_record.v
rtl/sys/nrv_sys_shell.v
rtl/sys/nrv_ldpc_lookaside_top.v
rtl/sys/nrv_regfile.v
rtl/tx/nrv_crc.v
rtl/tx/nrv_enc_packer.v
rtl/tx/nrv_enc_path.v
rtl/tx/nrv_ldpc_encoder.v
rtl/tx/nrv_rate_match.v
rtl/tx/nrv_seg_tx.v
rtl/tx/nrv_seq_div.v
rtl/tx/nrv_tb_params.v
