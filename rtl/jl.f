+incdir+rtl/include
rtl/jl_rst_sync.v
rtl/jl_fifo.v
rtl/jl_skid.v
rtl/jl_ram_sp.v
rtl/jl_ram_tiles.v
rtl/jl_h3.v
rtl/jl_secded_enc.v
rtl/jl_secded_dec.v
rtl/jl_req.v
rtl/jl_idx_lane.v
rtl/jl_idx_bad.v
rtl/jl_idx.v
rtl/jl_bf_rank.v
rtl/jl_bf_pack.v
rtl/jl_bf_lanes.v
rtl/jl_bf_issue.v
rtl/jl_bf_bank.v
rtl/jl_bf_poslen.v
rtl/jl_bf_reasm.v
rtl/jl_bf_perr.v
rtl/jl_bf.v
rtl/jl_prb_arb.v
rtl/jl_prb_credit.v
rtl/jl_prb_eng.v
rtl/jl_prb_err.v
rtl/jl_prb_hash.v
rtl/jl_prb_read.v
rtl/jl_prb_lane.v
rtl/jl_prb_pick.v
rtl/jl_prb.v
rtl/jl_rob.v
rtl/jl_upd_cnt.v
rtl/jl_upd_key.v
rtl/jl_upd_match.v
rtl/jl_upd_mem.v
rtl/jl_upd_reloc.v
rtl/jl_upd_fix.v
rtl/jl_upd_cmd.v
rtl/jl_upd_seq.v
rtl/jl_upd_loc.v
rtl/jl_upd_beat.v
rtl/jl_upd_port.v
rtl/jl_upd.v
rtl/jl_csr_log.v
rtl/jl_csr_stats.v
rtl/jl_csr.v
rtl/jl_top.v
