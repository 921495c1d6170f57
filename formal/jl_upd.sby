[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. jl_h3.v jl_upd_key.v jl_upd_cnt.v jl_upd_mem.v jl_upd_match.v jl_upd_reloc.v jl_upd_fix.v jl_upd_cmd.v jl_upd_seq.v jl_upd_loc.v jl_upd_beat.v jl_upd_port.v jl_upd.v jl_upd_formal.sv --top jl_upd_formal
hierarchy -top jl_upd_formal
cutpoint w:dut.u_loc.upd_key_marker_s2 w:dut.u_loc.upd_key_hash_s3 w:dut.upd_match_a_q w:dut.upd_match_b_q
cutpoint w:dut.upd_free_a_q w:dut.upd_free_b_q w:dut.upd_any_err_q w:dut.u_loc.upd_match_way
cutpoint w:dut.u_loc.upd_free_way w:dut.u_loc.upd_match_nh w:dut.u_beat.upd_filter_new_s3 w:dut.upd_word_s3
cutpoint w:dut.upd_sat_s3 w:dut.u_beat.upd_length_new_s3 w:dut.upd_length_zero_s3 w:dut.upd_mem_rd_ready
cutpoint w:dut.upd_mem_rd_rsp_* w:dut.upd_mem_wr_ready w:dut.upd_mem_wr_rsp_* w:dut.upd_zero_done
cutpoint w:dut.upd_mem_err_valid w:dut.upd_err_rec w:dut.upd_reloc_search_done w:dut.upd_reloc_found
cutpoint w:dut.upd_reloc_moves w:dut.upd_reloc_exec_done w:dut.upd_reloc_final_* w:dut.upd_reloc_prb_*
prep -top jl_upd_formal
memory_map
opt -fast

[files]
../rtl/include/jl_defs.vh
../rtl/include/jl_upd_states.vh
../rtl/jl_h3.v
../rtl/jl_upd_key.v
../rtl/jl_upd_cnt.v
../rtl/jl_upd_mem.v
../rtl/jl_upd_match.v
../rtl/jl_upd_reloc.v
../rtl/jl_upd_fix.v
../rtl/jl_upd_cmd.v
../rtl/jl_upd_seq.v
../rtl/jl_upd_loc.v
../rtl/jl_upd_beat.v
../rtl/jl_upd_port.v
../rtl/jl_upd.v
jl_upd_formal.sv
