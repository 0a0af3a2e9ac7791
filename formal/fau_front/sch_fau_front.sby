[tasks]
far_prove far
far_cover far
host_prove host
host_cover host
eng_prove eng
eng_cover eng
dp_prove dp
dp_cover dp

[options]
far_prove: mode prove
host_prove: mode prove
host_prove: depth 3
far_prove: depth 4
eng_prove: mode prove
eng_prove: depth 3
dp_prove: mode prove
dp_prove: depth 2
dp_prove: vcd_sim on
far_cover: mode cover
host_cover: mode cover
far_cover: depth 24
host_cover: depth 24
eng_cover: mode cover
eng_cover: depth 24
dp_cover: mode cover
dp_cover: depth 24
dp_cover: vcd off
eng: vcd off
host: vcd off

[engines]
smtbmc bitwuzla

[script]
far: read_verilog -sv -Irtl/include rtl/common/sch_ram_1r1w.v rtl/fau/sch_fau_region.v rtl/fau/sch_fau_far.v
far: chparam -set FAR_TAGS 8 sch_fau_far
far: read_slang -Irtl/include formal/fau_front/sch_fau_front_far.sv --top sch_fau_front_far
far: hierarchy -top sch_fau_front_far
host: read_verilog -sv -Irtl/include rtl/common/sch_ram_1r1w.v rtl/fau/sch_fau_region.v rtl/fau/sch_fau_host_req.v rtl/fau/sch_fau_host_rsp.v rtl/fau/sch_fau_host.v
host: chparam -set HOST_SLOTS 4 sch_fau_host
host: read_slang -Irtl/include formal/fau_front/sch_fau_front_host.sv --top sch_fau_front_host
host: hierarchy -top sch_fau_front_host
eng: read_verilog -sv -Irtl/include rtl/common/sch_ram_1r1w.v rtl/fau/sch_fau_eng.v
eng: chparam -set ENG_RSP_BEATS 4 sch_fau_eng
eng: read_slang -Irtl/include formal/fau_front/sch_fau_front_eng.sv --top sch_fau_front_eng
eng: hierarchy -top sch_fau_front_eng
dp: read_verilog -sv -Irtl/include rtl/common/sch_ram_sp.v rtl/common/sch_ram_1r1w.v rtl/common/sch_fifo.v rtl/fau/sch_fau_secded_enc.v rtl/fau/sch_fau_secded_dec.v rtl/fau/sch_fau_dp_bank.v rtl/fau/sch_fau_dp_op.v rtl/fau/sch_fau_dp_move.v rtl/fau/sch_fau_dp.v rtl/fau/sch_fau_dp_commit.v
dp: chparam -set LINES 8 -set SET_WAYS 4 -set RIDS 8 -set MOVE_SLOTS 2 sch_fau_dp
dp: chparam -set LINES 8 -set RIDS 8 -set MOVE_SLOTS 2 sch_fau_dp_commit
dp_prove: read_slang -Irtl/include -D DP_INDUCTION formal/fau_front/sch_fau_front_dp.sv --top sch_fau_front_dp
dp_cover: read_slang -Irtl/include -D QUICK_COVER formal/fau_front/sch_fau_front_dp.sv --top sch_fau_front_dp
dp: hierarchy -top sch_fau_front_dp
proc
flatten

# Free compare and ECC results, as in the whole-unit proof. Stop if a cut
# net is renamed, because the cut would silently vanish.
dp: select -assert-count 5 w:u_dp.u_op.key_equal w:u_dp.u_op.slot_equal w:u_dp.u_op.dest_empty w:u_dp.s1_word_corrected w:u_dp.s1_word_uncorrectable
dp: select -clear
dp: cutpoint w:u_dp.u_op.key_equal w:u_dp.u_op.slot_equal w:u_dp.u_op.dest_empty
dp: cutpoint w:u_dp.s1_word_corrected w:u_dp.s1_word_uncorrectable

# Free the bank read data as well. No property reads line data, and the
# banks, their ECC encoders and decoders then leave the model early.
dp: select -assert-count 1 w:u_dp.bank_rd_code
dp: select -clear
dp: cutpoint w:u_dp.bank_rd_code
dp: opt_clean
memory_map

# Merge the frontend's aliases first, because connect -set would cut a
# probe's alias off its driver
dp_prove: setattr -set keep 1 w:u_dp.p0_* w:u_dp.s1_* w:u_dp.s2_* w:u_dp.running w:u_dp.u_bank.g_bank*.u_queue.* w:u_dp_commit.s3_* w:u_dp_commit.a1_* w:u_dp_commit.ack_* w:u_dp_commit.running w:u_dp_commit.u_rsp.sch_fifo_* w:u_dp_commit.u_post.sch_fifo_* w:u_dp_commit.u_ack_table.* w:u_dp_commit.u_move.*
setattr -set keep 1 w:dut.sch_fau_* w:dut.u_rsp_buffer.g_flop.mem* w:u_dp.s1_word_*
host: setattr -set keep 1 w:dut.sch_fau_host_* w:dut.u_req.sch_fau_* w:dut.u_rsp.sch_fau_* w:dut.u_rsp.u_rdata.g_flop.mem* w:dut.u_rsp.u_rdata.rdata
opt_clean
dp: connect -set probe_word_corrected u_dp.s1_word_corrected
dp: connect -set probe_word_uncorrectable u_dp.s1_word_uncorrectable
dp_prove: connect -set probe_dp_running u_dp.running
dp_prove: connect -set probe_commit_running u_dp_commit.running
dp_prove: connect -set probe_p0_valid u_dp.p0_valid
dp_prove: connect -set probe_p0_beat u_dp.p0_beat
dp_prove: connect -set probe_p0_two u_dp.p0_two
dp_prove: connect -set probe_p0_inject u_dp.p0_inject
dp_prove: connect -set probe_p0_inject_kind u_dp.p0_inject_kind
dp_prove: connect -set probe_p0_move u_dp.p0_move
dp_prove: connect -set probe_p0_rqid u_dp.p0_rqid
dp_prove: connect -set probe_p0_src u_dp.p0_src
dp_prove: connect -set probe_p0_rid u_dp.p0_rid
dp_prove: connect -set probe_p0_op u_dp.p0_op
dp_prove: connect -set probe_p0_pair u_dp.p0_pair
dp_prove: connect -set probe_p0_cur_last u_dp.p0_cur_last
dp_prove: connect -set probe_s1_valid u_dp.s1_valid
dp_prove: connect -set probe_s1_beat u_dp.s1_beat
dp_prove: connect -set probe_s1_last u_dp.s1_last
dp_prove: connect -set probe_s1_inject u_dp.s1_inject
dp_prove: connect -set probe_s1_inject_kind u_dp.s1_inject_kind
dp_prove: connect -set probe_s1_move u_dp.s1_move
dp_prove: connect -set probe_s1_rqid u_dp.s1_rqid
dp_prove: connect -set probe_s1_src u_dp.s1_src
dp_prove: connect -set probe_s1_rid u_dp.s1_rid
dp_prove: connect -set probe_s1_op u_dp.s1_op
dp_prove: connect -set probe_s1_pair u_dp.s1_pair
dp_prove: connect -set probe_s2_beat u_dp.s2_beat
dp_prove: connect -set probe_s2_inject u_dp.s2_inject
dp_prove: connect -set probe_s2_inject_kind u_dp.s2_inject_kind
dp_prove: connect -set probe_s2_op u_dp.s2_op
dp_prove: connect -set probe_s3_last u_dp_commit.s3_last
dp_prove: connect -set probe_s3_rsp u_dp_commit.s3_rsp
dp_prove: connect -set probe_s3_post u_dp_commit.s3_post
dp_prove: connect -set probe_s3_ack_kind u_dp_commit.s3_ack_kind
dp_prove: connect -set probe_s3_release u_dp_commit.s3_release
dp_prove: connect -set probe_s3_move_alloc u_dp_commit.s3_move_alloc
dp_prove: connect -set probe_s3_move u_dp_commit.s3_move
dp_prove: connect -set probe_s3_rqid u_dp_commit.s3_rqid
dp_prove: connect -set probe_s3_src u_dp_commit.s3_src
dp_prove: connect -set probe_s3_rid u_dp_commit.s3_rid
dp_prove: connect -set probe_a1_valid u_dp_commit.a1_valid
dp_prove: connect -set probe_a1_tag u_dp_commit.a1_tag
dp_prove: connect -set probe_ack_busy u_dp_commit.ack_busy
dp_prove: connect -set probe_ack_next u_dp_commit.ack_next
dp_prove: connect -set probe_ack_rdata u_dp_commit.u_ack_table.rdata
dp_prove: connect -set probe_ack0 u_dp_commit.u_ack_table.g_flop.mem[0]
dp_prove: connect -set probe_ack1 u_dp_commit.u_ack_table.g_flop.mem[1]
dp_prove: connect -set probe_ack2 u_dp_commit.u_ack_table.g_flop.mem[2]
dp_prove: connect -set probe_ack3 u_dp_commit.u_ack_table.g_flop.mem[3]
dp_prove: connect -set probe_ack4 u_dp_commit.u_ack_table.g_flop.mem[4]
dp_prove: connect -set probe_ack5 u_dp_commit.u_ack_table.g_flop.mem[5]
dp_prove: connect -set probe_ack6 u_dp_commit.u_ack_table.g_flop.mem[6]
dp_prove: connect -set probe_ack7 u_dp_commit.u_ack_table.g_flop.mem[7]
dp_prove: connect -set probe_ack8 u_dp_commit.u_ack_table.g_flop.mem[8]
dp_prove: connect -set probe_ack9 u_dp_commit.u_ack_table.g_flop.mem[9]
dp_prove: connect -set probe_ack10 u_dp_commit.u_ack_table.g_flop.mem[10]
dp_prove: connect -set probe_ack11 u_dp_commit.u_ack_table.g_flop.mem[11]
dp_prove: connect -set probe_ack12 u_dp_commit.u_ack_table.g_flop.mem[12]
dp_prove: connect -set probe_rsp_rptr u_dp_commit.u_rsp.sch_fifo_read_ptr
dp_prove: connect -set probe_rsp_wptr u_dp_commit.u_rsp.sch_fifo_write_ptr
dp_prove: connect -set probe_rsp0 u_dp_commit.u_rsp.sch_fifo_store[0]
dp_prove: connect -set probe_rsp1 u_dp_commit.u_rsp.sch_fifo_store[1]
dp_prove: connect -set probe_rsp2 u_dp_commit.u_rsp.sch_fifo_store[2]
dp_prove: connect -set probe_rsp3 u_dp_commit.u_rsp.sch_fifo_store[3]
dp_prove: connect -set probe_rsp4 u_dp_commit.u_rsp.sch_fifo_store[4]
dp_prove: connect -set probe_rsp5 u_dp_commit.u_rsp.sch_fifo_store[5]
dp_prove: connect -set probe_rsp6 u_dp_commit.u_rsp.sch_fifo_store[6]
dp_prove: connect -set probe_post_rptr u_dp_commit.u_post.sch_fifo_read_ptr
dp_prove: connect -set probe_post_wptr u_dp_commit.u_post.sch_fifo_write_ptr
dp_prove: connect -set probe_post0 u_dp_commit.u_post.sch_fifo_store[0]
dp_prove: connect -set probe_post1 u_dp_commit.u_post.sch_fifo_store[1]
dp_prove: connect -set probe_post2 u_dp_commit.u_post.sch_fifo_store[2]
dp_prove: connect -set probe_post3 u_dp_commit.u_post.sch_fifo_store[3]
dp_prove: connect -set probe_post4 u_dp_commit.u_post.sch_fifo_store[4]
dp_prove: connect -set probe_post5 u_dp_commit.u_post.sch_fifo_store[5]
dp_prove: connect -set probe_post6 u_dp_commit.u_post.sch_fifo_store[6]
dp_prove: connect -set probe_fq_count0 u_dp.u_bank.g_bank[0].u_queue.count
dp_prove: connect -set probe_fq_rptr0 u_dp.u_bank.g_bank[0].u_queue.sch_fifo_read_ptr
dp_prove: connect -set probe_fq_wptr0 u_dp.u_bank.g_bank[0].u_queue.sch_fifo_write_ptr
dp_prove: connect -set probe_fq0_0 u_dp.u_bank.g_bank[0].u_queue.sch_fifo_store[0]
dp_prove: connect -set probe_fq0_1 u_dp.u_bank.g_bank[0].u_queue.sch_fifo_store[1]
dp_prove: connect -set probe_fq_count1 u_dp.u_bank.g_bank[1].u_queue.count
dp_prove: connect -set probe_fq_rptr1 u_dp.u_bank.g_bank[1].u_queue.sch_fifo_read_ptr
dp_prove: connect -set probe_fq_wptr1 u_dp.u_bank.g_bank[1].u_queue.sch_fifo_write_ptr
dp_prove: connect -set probe_fq1_0 u_dp.u_bank.g_bank[1].u_queue.sch_fifo_store[0]
dp_prove: connect -set probe_fq1_1 u_dp.u_bank.g_bank[1].u_queue.sch_fifo_store[1]
dp_prove: connect -set probe_mv_busy u_dp_commit.u_move.busy
dp_prove: connect -set probe_mv_pending u_dp_commit.u_move.pending
dp_prove: connect -set probe_mv_src0 u_dp_commit.u_move.src[0]
dp_prove: connect -set probe_mv_rid0 u_dp_commit.u_move.rid[0]
dp_prove: connect -set probe_mv_rqid0 u_dp_commit.u_move.rqid[0]
dp_prove: connect -set probe_mv_src1 u_dp_commit.u_move.src[1]
dp_prove: connect -set probe_mv_rid1 u_dp_commit.u_move.rid[1]
dp_prove: connect -set probe_mv_rqid1 u_dp_commit.u_move.rqid[1]
eng: connect -set probe_live dut.sch_fau_live
eng: connect -set probe_q0 dut.sch_fau_q_mem[0]
eng: connect -set probe_q1 dut.sch_fau_q_mem[1]
eng: connect -set probe_q2 dut.sch_fau_q_mem[2]
eng: connect -set probe_q3 dut.sch_fau_q_mem[3]
eng: connect -set probe_q4 dut.sch_fau_q_mem[4]
eng: connect -set probe_q5 dut.sch_fau_q_mem[5]
eng: connect -set probe_qcount0 dut.sch_fau_q_count[0]
eng: connect -set probe_qcount1 dut.sch_fau_q_count[1]
eng: connect -set probe_qcount2 dut.sch_fau_q_count[2]
eng: connect -set probe_qrptr dut.sch_fau_q_rptr
eng: connect -set probe_qwptr dut.sch_fau_q_wptr
eng: connect -set probe_rb0 dut.u_rsp_buffer.g_flop.mem[0]
eng: connect -set probe_rb1 dut.u_rsp_buffer.g_flop.mem[1]
eng: connect -set probe_rb2 dut.u_rsp_buffer.g_flop.mem[2]
eng: connect -set probe_rb3 dut.u_rsp_buffer.g_flop.mem[3]
eng: connect -set probe_rdata dut.sch_fau_rb_rdata
eng: connect -set probe_rb_rd dut.sch_fau_rb_rd
eng: connect -set probe_rb_wr dut.sch_fau_rb_wr
eng: connect -set probe_rb_level dut.sch_fau_rb_level
eng: connect -set probe_rb_raddr dut.sch_fau_rb_raddr
eng: connect -set probe_rb_waddr dut.sch_fau_rb_waddr
eng: connect -set probe_rb_pend dut.sch_fau_rb_pend
eng: connect -set probe_sk0 dut.sch_fau_sk_mem[0]
eng: connect -set probe_sk1 dut.sch_fau_sk_mem[1]
eng: connect -set probe_sk_count dut.sch_fau_sk_count
eng: connect -set probe_sk_head dut.sch_fau_sk_head
eng: connect -set probe_used dut.sch_fau_rsp_used
eng: connect -set probe_room dut.sch_fau_rsp_room
eng: connect -set probe_ctx_read dut.sch_fau_ctx_read
host: connect -set probe_req_live dut.u_req.sch_fau_live
host: connect -set probe_rsp_live dut.u_rsp.sch_fau_live
host: connect -set probe_open_count dut.u_req.sch_fau_open_count
host: connect -set probe_ar_wptr dut.u_req.sch_fau_ar_wptr
host: connect -set probe_ar_rptr dut.u_req.sch_fau_ar_rptr
host: connect -set probe_ar_count dut.u_req.sch_fau_ar_count
host: connect -set probe_ar_fresh dut.u_req.sch_fau_ar_fresh_slot
host: connect -set probe_ar_owned dut.u_req.sch_fau_ar_owned
host: connect -set probe_ar_mem0 dut.u_req.sch_fau_ar_mem[0]
host: connect -set probe_ar_mem1 dut.u_req.sch_fau_ar_mem[1]
host: connect -set probe_ar_mem2 dut.u_req.sch_fau_ar_mem[2]
host: connect -set probe_ar_mem3 dut.u_req.sch_fau_ar_mem[3]
host: connect -set probe_aw_wptr dut.u_req.sch_fau_aw_wptr
host: connect -set probe_aw_rptr dut.u_req.sch_fau_aw_rptr
host: connect -set probe_aw_count dut.u_req.sch_fau_aw_count
host: connect -set probe_aw_fresh dut.u_req.sch_fau_aw_fresh_slot
host: connect -set probe_aw_owned dut.u_req.sch_fau_aw_owned
host: connect -set probe_aw_mem0 dut.u_req.sch_fau_aw_mem[0]
host: connect -set probe_aw_mem1 dut.u_req.sch_fau_aw_mem[1]
host: connect -set probe_aw_mem2 dut.u_req.sch_fau_aw_mem[2]
host: connect -set probe_aw_mem3 dut.u_req.sch_fau_aw_mem[3]
host: connect -set probe_w_count dut.u_req.sch_fau_w_count
host: connect -set probe_wdrop_seen dut.u_req.sch_fau_wdrop_seen
host: connect -set probe_alloc dut.sch_fau_host_alloc
host: connect -set probe_alloc_write dut.sch_fau_host_alloc_write
host: connect -set probe_free_slot dut.sch_fau_host_free_slot
host: connect -set probe_busy dut.u_rsp.sch_fau_slot_busy
host: connect -set probe_done dut.u_rsp.sch_fau_slot_done
host: connect -set probe_write dut.u_rsp.sch_fau_slot_write
host: connect -set probe_zero dut.u_rsp.sch_fau_slot_zero
host: connect -set probe_older dut.u_rsp.sch_fau_slot_older
host: connect -set probe_id0 dut.u_rsp.sch_fau_slot_id[0]
host: connect -set probe_id1 dut.u_rsp.sch_fau_slot_id[1]
host: connect -set probe_id2 dut.u_rsp.sch_fau_slot_id[2]
host: connect -set probe_id3 dut.u_rsp.sch_fau_slot_id[3]
host: connect -set probe_len0 dut.u_rsp.sch_fau_slot_len[0]
host: connect -set probe_len1 dut.u_rsp.sch_fau_slot_len[1]
host: connect -set probe_len2 dut.u_rsp.sch_fau_slot_len[2]
host: connect -set probe_len3 dut.u_rsp.sch_fau_slot_len[3]
host: connect -set probe_resp0 dut.u_rsp.sch_fau_slot_resp[0]
host: connect -set probe_resp1 dut.u_rsp.sch_fau_slot_resp[1]
host: connect -set probe_resp2 dut.u_rsp.sch_fau_slot_resp[2]
host: connect -set probe_resp3 dut.u_rsp.sch_fau_slot_resp[3]
host: connect -set probe_ret_r_valid dut.u_rsp.sch_fau_ret_r_valid
host: connect -set probe_ret_r_slot dut.u_rsp.sch_fau_ret_r_slot
host: connect -set probe_ret_b_valid dut.u_rsp.sch_fau_ret_b_valid
host: connect -set probe_ret_b_slot dut.u_rsp.sch_fau_ret_b_slot
host: connect -set probe_r_last_grant dut.u_rsp.sch_fau_r_last_grant
host: connect -set probe_r_burst dut.u_rsp.sch_fau_r_burst
host: connect -set probe_r_burst_slot dut.u_rsp.sch_fau_r_burst_slot
host: connect -set probe_r_burst_left dut.u_rsp.sch_fau_r_burst_left
host: connect -set probe_r_zero dut.u_rsp.sch_fau_r_zero
host: connect -set probe_r_ready_q dut.u_rsp.sch_fau_r_ready_q
host: connect -set probe_r_gone dut.u_rsp.sch_fau_r_gone
host: connect -set probe_r_pick dut.u_rsp.sch_fau_r_pick
host: connect -set probe_r_final dut.u_rsp.sch_fau_r_final
host: connect -set probe_r_slot dut.u_rsp.sch_fau_r_slot
host: connect -set probe_b_last_grant dut.u_rsp.sch_fau_b_last_grant
host: connect -set probe_b_ready_q dut.u_rsp.sch_fau_b_ready_q
host: connect -set probe_b_gone dut.u_rsp.sch_fau_b_gone
host: connect -set probe_b_pick dut.u_rsp.sch_fau_b_pick
host: connect -set probe_b_slot dut.u_rsp.sch_fau_b_slot
host: connect -set probe_data0 dut.u_rsp.u_rdata.g_flop.mem[0]
host: connect -set probe_data1 dut.u_rsp.u_rdata.g_flop.mem[1]
host: connect -set probe_data2 dut.u_rsp.u_rdata.g_flop.mem[2]
host: connect -set probe_data3 dut.u_rsp.u_rdata.g_flop.mem[3]
host: connect -set probe_rdata dut.u_rsp.u_rdata.rdata
far: connect -set probe_live dut.sch_fau_live
far: connect -set probe_wptr dut.sch_fau_req_wptr
far: connect -set probe_rptr dut.sch_fau_req_rptr
far: connect -set probe_count dut.sch_fau_req_count
far: connect -set probe_fresh dut.sch_fau_req_fresh_slot
far: connect -set probe_owned dut.sch_fau_req_owned
far: connect -set probe_mem0 dut.sch_fau_req_mem[0]
far: connect -set probe_mem1 dut.sch_fau_req_mem[1]
far: connect -set probe_mem2 dut.sch_fau_req_mem[2]
far: connect -set probe_mem3 dut.sch_fau_req_mem[3]
far: connect -set probe_tag_valid dut.sch_fau_req_tag_valid
far: connect -set probe_qtag0 dut.sch_fau_req_tag[0]
far: connect -set probe_qtag1 dut.sch_fau_req_tag[1]
far: connect -set probe_qtag2 dut.sch_fau_req_tag[2]
far: connect -set probe_qtag3 dut.sch_fau_req_tag[3]
far: connect -set probe_reuse_hold dut.sch_fau_reuse_hold
far: connect -set probe_reuse_ptr dut.sch_fau_reuse_ptr
far: connect -set probe_busy dut.sch_fau_tag_busy
far: connect -set probe_done dut.sch_fau_tag_done
far: connect -set probe_two dut.sch_fau_tag_two
far: connect -set probe_zero dut.sch_fau_tag_zero
far: connect -set probe_beat dut.sch_fau_tag_beat
far: connect -set probe_last0 dut.sch_fau_tag_last0
far: connect -set probe_above dut.sch_fau_out_above
far: connect -set probe_second dut.sch_fau_out_second
far: connect -set probe_second_tag dut.sch_fau_out_second_tag
far: connect -set probe_req_epoch dut.sch_fau_req_epoch
far: connect -set probe_tag_epoch dut.sch_fau_tag_epoch
dp_prove: setattr -unset keep w:u_dp.p0_* w:u_dp.s1_* w:u_dp.s2_* w:u_dp.running w:u_dp.u_bank.g_bank*.u_queue.* w:u_dp_commit.s3_* w:u_dp_commit.a1_* w:u_dp_commit.ack_* w:u_dp_commit.running w:u_dp_commit.u_rsp.sch_fifo_* w:u_dp_commit.u_post.sch_fifo_* w:u_dp_commit.u_ack_table.* w:u_dp_commit.u_move.*
setattr -unset keep w:dut.sch_fau_* w:dut.u_rsp_buffer.g_flop.mem* w:u_dp.s1_word_*
host: setattr -unset keep w:dut.sch_fau_host_* w:dut.u_req.sch_fau_* w:dut.u_rsp.sch_fau_* w:dut.u_rsp.u_rdata.g_flop.mem* w:dut.u_rsp.u_rdata.rdata
far: check -assert
host: check -assert
eng: check
far: prep -top sch_fau_front_far
host: prep -top sch_fau_front_host
eng: prep -top sch_fau_front_eng
dp: prep -top sch_fau_front_dp
opt -fast

# Stop if a probe or a datapath net is left undriven or doubly driven
dp_prove: check -assert
setundef -undriven -anyseq

# Keep only the cone of the properties, bit by bit
dp: splitcells
dp: splitnets -driver
dp: select -set cone t:$check %ci*
dp: delete t:* @cone %d
dp: opt_clean

[files]
rtl/include rtl/include
rtl/common rtl/common
rtl/fau rtl/fau
formal/fau_front/sch_fau_front_far.sv formal/fau_front/sch_fau_front_far.sv
formal/fau_front/sch_fau_front_host.sv formal/fau_front/sch_fau_front_host.sv
formal/fau_front/sch_fau_front_dp.sv formal/fau_front/sch_fau_front_dp.sv
formal/fau_front/sch_fau_front_eng.sv formal/fau_front/sch_fau_front_eng.sv
