`verilator_config
// The small build's simulation netlist needs more than 7.5 GB when it is
// compiled in one piece, so every unit below the top is compiled alone.
hier_block -module "snr_cp"
hier_block -module "snr_dma_op"
hier_block -module "snr_dma_rd"
hier_block -module "snr_dma_wr"
hier_block -module "snr_gemm_acc"
hier_block -module "snr_gemm_ctl"
hier_block -module "snr_gemm_out"
hier_block -module "snr_opt"
hier_block -module "snr_pe"
hier_block -module "snr_requant"
hier_block -module "snr_spad"
hier_block -module "snr_stager"
hier_block -module "snr_tvt"
hier_block -module "snr_vec_ctrl"
hier_block -module "snr_vec_lane"
hier_block -module "snr_vec_norm"
hier_block -module "snr_vec_rd"
hier_block -module "snr_vec_red"
hier_block -module "snr_vec_seq"
hier_block -module "snr_vec_tables"
hier_block -module "snr_vec_wasm"
