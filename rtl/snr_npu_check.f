check/snr_reset_sync_chk.sv
check/snr_ram_sp_chk.sv
check/snr_ram_1r1w_chk.sv
check/snr_fifo_chk.sv
check/snr_fifo_ram_chk.sv
check/snr_rr_arb_chk.sv
check/snr_spad_chk.sv
check/snr_spad_bank_chk.sv
check/snr_spad_fence_chk.sv
check/snr_opt_chk.sv
check/snr_cp_chk.sv
check/snr_dma_chk.sv
check/snr_tvt_chk.sv
check/snr_corner_turn_chk.sv
check/snr_pe_chk.sv
check/snr_array_chk.sv
check/snr_requant_chk.sv
check/snr_gemm_acc_chk.sv
check/snr_gemm_fetch_chk.sv
check/snr_gemm_out_chk.sv
check/snr_gemm_slot_chk.sv
check/snr_gemm_chk.sv
check/snr_vec_chk.sv
check/snr_cover.sv
