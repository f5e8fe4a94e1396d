# Extra pass of the pending chunk loop, on row 8 of 8-row arrays, at LLR_W = 1

[gold]
read_slang --no-implicit-memories -G LLR_W=1 --top ssn_deint_rows gold/rtl/common/ssn_pkg.sv gold/rtl/deint/ssn_deint_pkg.sv gold/rtl/deint/ssn_deint_pick.sv gold/rtl/deint/ssn_deint_rows.sv
prep -top ssn_deint_rows

[gate]
read_slang --no-implicit-memories -G LLR_W=1 --top ssn_deint_rows gold/rtl/common/ssn_pkg.sv gold/rtl/deint/ssn_deint_pkg.sv gold/rtl/deint/ssn_deint_pick.sv gate/rtl/deint/ssn_deint_rows.sv
prep -top ssn_deint_rows

[collect *]
group asm_q
group busy_o
group cand_rank
group cand_valid
group chunk_last_i
group clk_i
group col_last_i
group do_a_i
group do_b_i
group fit_a_o
group fit_ab_o
group flush_a
group flush_b
group flush_i
group is_start_a
group is_start_b
group issue_data_q
group issue_load
group issue_op_q
group issue_valid_q
group llr_a_i
group llr_b_i
group lo_b
group lo_q
group load_i
group main_age_q
group main_data_q
group main_op_q
group main_valid_q
group op_a
group op_b
group op_data_o
group op_o
group op_ready_i
group op_valid_o
group pick
group pick_data
group pick_op
group pick_valid
group pos_b
group pos_q
group qm_i
group rst_ni
group side_pick
group side_pick_valid
group side_valid_q
group side_waddr_o
group side_wdata_o
group side_we_o
group stamp_q
group start_age_q
group start_data_q
group start_i
group start_op_q
group start_valid_q
group sym_a_i
group sym_b_i
group u_pick.index_o
group u_pick.level_index
group u_pick.level_rank
group u_pick.level_valid
group u_pick.rank_i
group u_pick.valid_i
group u_pick.valid_o
group wrapped_i

[strategy sat]
use sat
depth 1
timeout 300
