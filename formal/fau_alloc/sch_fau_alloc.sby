[tasks]
cover
prove
live

[options]
cover: mode cover
cover: depth 24
prove: mode prove
prove: depth 1
live: mode prove
live: depth 1

[engines]
cover: smtbmc yices
prove: smtbmc bitwuzla
live: smtbmc bitwuzla

[script]
read_verilog -sv -Irtl/include rtl/common/sch_ram_1r1w.v rtl/fau/sch_fau_alloc_pool.v rtl/fau/sch_fau_alloc_in.v rtl/fau/sch_fau_alloc_age.v rtl/fau/sch_fau_alloc_lct.v rtl/fau/sch_fau_alloc.v
chparam -set LINES 8 -set SET_WAYS 4 -set LCT_ENTRIES 4 -set HOST_RESERVE 2 -set RIDS 8 sch_fau_alloc
chparam -set LINES 8 -set SET_WAYS 4 -set RIDS 8 sch_fau_alloc_in
cover: read_slang -Irtl/include formal/fau_alloc/sch_fau_alloc_formal.sv --top sch_fau_alloc_formal
prove: read_slang -Irtl/include formal/fau_alloc/sch_fau_alloc_formal.sv --top sch_fau_alloc_formal
live: read_slang -Irtl/include -D PROGRESS formal/fau_alloc/sch_fau_alloc_formal.sv --top sch_fau_alloc_formal
hierarchy -top sch_fau_alloc_formal
proc
flatten

# Tie the harness probes to the state inside the parts, first registers,
# then the words of the tag banks and slot arrays once they are mapped. A
# renamed net stops the proof here, because connect cannot parse it. The
# probes have no driver of their own, and -nounset keeps the nets that the
# harness reads them through.
connect -nounset -set probe_a2_valid u_alloc.a2_valid
connect -nounset -set probe_a2_sweep u_alloc.a2_sweep
connect -nounset -set probe_a2_rqid u_alloc.a2_rqid
connect -nounset -set probe_a2_op u_alloc.a2_op
connect -nounset -set probe_a2_line0 u_alloc.a2_line0
connect -nounset -set probe_a2_line1 u_alloc.a2_line1
connect -nounset -set probe_a2_pair u_alloc.a2_pair
connect -nounset -set probe_a2_host u_alloc.a2_host
connect -nounset -set probe_need_entries u_alloc.need_entries
connect -nounset -set probe_last_valid u_alloc.last_valid
connect -nounset -set probe_last_way0 u_alloc.last_way0
connect -nounset -set probe_last_way1 u_alloc.last_way1
connect -nounset -set probe_last_new0 u_alloc.last_new0
connect -nounset -set probe_last_new1 u_alloc.last_new1
connect -nounset -set probe_last_pair u_alloc.last_pair
connect -nounset -set probe_last_line0 u_alloc.last_line0
connect -nounset -set probe_last_line1 u_alloc.last_line1
connect -nounset -set probe_claim_valid u_alloc.claim_valid
connect -nounset -set probe_claim_slot u_alloc.claim_slot
connect -nounset -set probe_claim_host u_alloc.claim_host
connect -nounset -set probe_claim_entries u_alloc.claim_entries
connect -nounset -set probe_tag_valid u_alloc.u_lct.tag_valid
connect -nounset -set probe_drain u_alloc.u_lct.drain
connect -nounset -set probe_entry u_alloc.u_lct.entry
connect -nounset -set probe_used_base u_alloc.u_lct.used_base
connect -nounset -set probe_used_add u_alloc.u_lct.used_add
connect -nounset -set probe_used_bound u_alloc.u_lct.used_bound
connect -nounset -set probe_freed u_alloc.u_lct.freed
connect -nounset -set probe_tw_valid0 u_alloc.u_lct.tw_valid0
connect -nounset -set probe_tw_valid1 u_alloc.u_lct.tw_valid1
connect -nounset -set probe_tw_way0 u_alloc.u_lct.tw_way0
connect -nounset -set probe_tw_way1 u_alloc.u_lct.tw_way1
connect -nounset -set probe_tw_line0 u_alloc.u_lct.tw_line0
connect -nounset -set probe_tw_line1 u_alloc.u_lct.tw_line1
connect -nounset -set probe_count_pending u_alloc.u_lct.count_pending
connect -nounset -set probe_count[3:0] u_alloc.u_lct.gen_way[0].count
connect -nounset -set probe_count[7:4] u_alloc.u_lct.gen_way[1].count
connect -nounset -set probe_count[11:8] u_alloc.u_lct.gen_way[2].count
connect -nounset -set probe_count[15:12] u_alloc.u_lct.gen_way[3].count
connect -nounset -set probe_count[19:16] u_alloc.u_lct.gen_way[4].count
connect -nounset -set probe_count[23:20] u_alloc.u_lct.gen_way[5].count
connect -nounset -set probe_count[27:24] u_alloc.u_lct.gen_way[6].count
connect -nounset -set probe_count[31:28] u_alloc.u_lct.gen_way[7].count
connect -nounset -set probe_older[15:0] u_alloc.u_age.older[0]
connect -nounset -set probe_older[31:16] u_alloc.u_age.older[1]
connect -nounset -set probe_older[47:32] u_alloc.u_age.older[2]
connect -nounset -set probe_older[63:48] u_alloc.u_age.older[3]
connect -nounset -set probe_older[79:64] u_alloc.u_age.older[4]
connect -nounset -set probe_older[95:80] u_alloc.u_age.older[5]
connect -nounset -set probe_older[111:96] u_alloc.u_age.older[6]
connect -nounset -set probe_older[127:112] u_alloc.u_age.older[7]
connect -nounset -set probe_older[143:128] u_alloc.u_age.older[8]
connect -nounset -set probe_older[159:144] u_alloc.u_age.older[9]
connect -nounset -set probe_older[175:160] u_alloc.u_age.older[10]
connect -nounset -set probe_older[191:176] u_alloc.u_age.older[11]
connect -nounset -set probe_older[207:192] u_alloc.u_age.older[12]
connect -nounset -set probe_older[223:208] u_alloc.u_age.older[13]
connect -nounset -set probe_older[239:224] u_alloc.u_age.older[14]
connect -nounset -set probe_older[255:240] u_alloc.u_age.older[15]
connect -nounset -set probe_free_list[2:0] u_in.free_list[0]
connect -nounset -set probe_free_list[5:3] u_in.free_list[1]
connect -nounset -set probe_free_list[8:6] u_in.free_list[2]
connect -nounset -set probe_free_list[11:9] u_in.free_list[3]
connect -nounset -set probe_free_list[14:12] u_in.free_list[4]
connect -nounset -set probe_free_list[17:15] u_in.free_list[5]
connect -nounset -set probe_free_list[20:18] u_in.free_list[6]
connect -nounset -set probe_free_list[23:21] u_in.free_list[7]
connect -nounset -set probe_free_rd u_in.free_rd
connect -nounset -set probe_free_wr u_in.free_wr
connect -nounset -set probe_free_head u_in.free_head
connect -nounset -set probe_free_count u_in.free_count
connect -nounset -set probe_slot_pair u_in.slot_pair
connect -nounset -set probe_slot_host u_in.slot_host
connect -nounset -set probe_slot_wr[2:0] u_in.slot_wr[0]
connect -nounset -set probe_slot_wr[5:3] u_in.slot_wr[1]
connect -nounset -set probe_slot_head[2:0] u_in.slot_head[0]
connect -nounset -set probe_slot_head[5:3] u_in.slot_head[1]
connect -nounset -set probe_slot_issue[2:0] u_in.slot_issue[0]
connect -nounset -set probe_slot_issue[5:3] u_in.slot_issue[1]
connect -nounset -set probe_eng_used u_in.u_pool.eng_used
connect -nounset -set probe_eng_flight u_in.u_pool.eng_flight
connect -nounset -set probe_eng_pair u_in.u_pool.eng_pair
connect -nounset -set probe_eng_dep[7:0] u_in.u_pool.eng_dep[0]
connect -nounset -set probe_eng_dep[15:8] u_in.u_pool.eng_dep[1]
connect -nounset -set probe_eng_dep[23:16] u_in.u_pool.eng_dep[2]
connect -nounset -set probe_eng_dep[31:24] u_in.u_pool.eng_dep[3]
connect -nounset -set probe_eng_dep[39:32] u_in.u_pool.eng_dep[4]
connect -nounset -set probe_eng_dep[47:40] u_in.u_pool.eng_dep[5]
connect -nounset -set probe_eng_dep[55:48] u_in.u_pool.eng_dep[6]
connect -nounset -set probe_eng_dep[63:56] u_in.u_pool.eng_dep[7]
connect -nounset -set probe_eng_wait[2:0] u_in.u_pool.eng_wait[0]
connect -nounset -set probe_eng_wait[5:3] u_in.u_pool.eng_wait[1]
connect -nounset -set probe_eng_wait[8:6] u_in.u_pool.eng_wait[2]
connect -nounset -set probe_eng_wait[11:9] u_in.u_pool.eng_wait[3]
connect -nounset -set probe_eng_wait[14:12] u_in.u_pool.eng_wait[4]
connect -nounset -set probe_eng_wait[17:15] u_in.u_pool.eng_wait[5]
connect -nounset -set probe_eng_wait[20:18] u_in.u_pool.eng_wait[6]
connect -nounset -set probe_eng_wait[23:21] u_in.u_pool.eng_wait[7]
connect -nounset -set probe_fail_q u_in.fail_q
connect -nounset -set probe_fail_src_q u_in.fail_src_q
connect -nounset -set probe_fail_slot_q u_in.fail_slot_q
connect -nounset -set probe_drop_q u_in.drop_q
connect -nounset -set probe_drop_slot_q u_in.drop_slot_q
connect -nounset -set probe_running u_in.running
connect -nounset -set probe_accept_last u_in.accept_last
connect -nounset -set probe_pick_last u_in.pick_last
connect -nounset -set probe_a2_elder u_alloc.a2_elder
connect -nounset -set probe_a2_hitvec0 u_alloc.a2_hitvec0
connect -nounset -set probe_a2_hitvec1 u_alloc.a2_hitvec1
connect -nounset -set probe_a2_eq[0] u_alloc.a2_eq00
connect -nounset -set probe_a2_eq[1] u_alloc.a2_eq01
connect -nounset -set probe_a2_eq[2] u_alloc.a2_eq10
connect -nounset -set probe_a2_eq[3] u_alloc.a2_eq11
connect -nounset -set probe_a2_prior_eq[0] u_alloc.a2_prior_eq00
connect -nounset -set probe_a2_prior_eq[1] u_alloc.a2_prior_eq01
connect -nounset -set probe_a2_prior_eq[2] u_alloc.a2_prior_eq10
connect -nounset -set probe_a2_prior_eq[3] u_alloc.a2_prior_eq11
connect -nounset -set probe_prior_valid u_alloc.prior_valid
connect -nounset -set probe_prior_way0 u_alloc.prior_way0
connect -nounset -set probe_prior_way1 u_alloc.prior_way1
connect -nounset -set probe_prior_new0 u_alloc.prior_new0
connect -nounset -set probe_prior_new1 u_alloc.prior_new1
connect -nounset -set probe_prior_pair u_alloc.prior_pair
connect -nounset -set probe_gone_valid u_alloc.u_lct.gone_valid
connect -nounset -set probe_gone_way[2:0] u_alloc.u_lct.gone_way[0]
connect -nounset -set probe_gone_way[5:3] u_alloc.u_lct.gone_way[1]
connect -nounset -set probe_gone_way[8:6] u_alloc.u_lct.gone_way[2]
connect -nounset -set probe_gone_way[11:9] u_alloc.u_lct.gone_way[3]
connect -nounset -set probe_eng_older[7:0] u_in.u_pool.eng_older[0]
connect -nounset -set probe_eng_older[15:8] u_in.u_pool.eng_older[1]
connect -nounset -set probe_eng_older[23:16] u_in.u_pool.eng_older[2]
connect -nounset -set probe_eng_older[31:24] u_in.u_pool.eng_older[3]
connect -nounset -set probe_eng_older[39:32] u_in.u_pool.eng_older[4]
connect -nounset -set probe_eng_older[47:40] u_in.u_pool.eng_older[5]
connect -nounset -set probe_eng_older[55:48] u_in.u_pool.eng_older[6]
connect -nounset -set probe_eng_older[63:56] u_in.u_pool.eng_older[7]

memory -nomap
memory_map
connect -nounset -set probe_bank[41:0] u_alloc.u_lct.gen_bank[0].bank[0]
connect -nounset -set probe_bank[83:42] u_alloc.u_lct.gen_bank[1].bank[0]
connect -nounset -set probe_bank[125:84] u_alloc.u_lct.gen_bank[2].bank[0]
connect -nounset -set probe_bank[167:126] u_alloc.u_lct.gen_bank[3].bank[0]
connect -nounset -set probe_bank[209:168] u_alloc.u_lct.gen_bank[0].bank[1]
connect -nounset -set probe_bank[251:210] u_alloc.u_lct.gen_bank[1].bank[1]
connect -nounset -set probe_bank[293:252] u_alloc.u_lct.gen_bank[2].bank[1]
connect -nounset -set probe_bank[335:294] u_alloc.u_lct.gen_bank[3].bank[1]
connect -nounset -set probe_slot_line0[41:0] u_in.slot_line0[0]
connect -nounset -set probe_slot_line0[83:42] u_in.slot_line0[1]
connect -nounset -set probe_slot_line0[125:84] u_in.slot_line0[2]
connect -nounset -set probe_slot_line0[167:126] u_in.slot_line0[3]
connect -nounset -set probe_slot_line0[209:168] u_in.slot_line0[4]
connect -nounset -set probe_slot_line0[251:210] u_in.slot_line0[5]
connect -nounset -set probe_slot_line0[293:252] u_in.slot_line0[6]
connect -nounset -set probe_slot_line0[335:294] u_in.slot_line0[7]
connect -nounset -set probe_slot_line1[41:0] u_in.slot_line1[0]
connect -nounset -set probe_slot_line1[83:42] u_in.slot_line1[1]
connect -nounset -set probe_slot_line1[125:84] u_in.slot_line1[2]
connect -nounset -set probe_slot_line1[167:126] u_in.slot_line1[3]
connect -nounset -set probe_slot_line1[209:168] u_in.slot_line1[4]
connect -nounset -set probe_slot_line1[251:210] u_in.slot_line1[5]
connect -nounset -set probe_slot_line1[293:252] u_in.slot_line1[6]
connect -nounset -set probe_slot_line1[335:294] u_in.slot_line1[7]
connect -nounset -set probe_slot_rqid[2:0] u_in.slot_rqid[0]
connect -nounset -set probe_slot_rqid[5:3] u_in.slot_rqid[1]
connect -nounset -set probe_slot_rqid[8:6] u_in.slot_rqid[2]
connect -nounset -set probe_slot_rqid[11:9] u_in.slot_rqid[3]
connect -nounset -set probe_slot_rqid[14:12] u_in.slot_rqid[4]
connect -nounset -set probe_slot_rqid[17:15] u_in.slot_rqid[5]
connect -nounset -set probe_slot_rqid[20:18] u_in.slot_rqid[6]
connect -nounset -set probe_slot_rqid[23:21] u_in.slot_rqid[7]
connect -nounset -set probe_slot_op[3:0] u_in.slot_op[0]
connect -nounset -set probe_slot_op[7:4] u_in.slot_op[1]
connect -nounset -set probe_slot_op[11:8] u_in.slot_op[2]
connect -nounset -set probe_slot_op[15:12] u_in.slot_op[3]
connect -nounset -set probe_slot_op[19:16] u_in.slot_op[4]
connect -nounset -set probe_slot_op[23:20] u_in.slot_op[5]
connect -nounset -set probe_slot_op[27:24] u_in.slot_op[6]
connect -nounset -set probe_slot_op[31:28] u_in.slot_op[7]
connect -nounset -set probe_eng_line0[41:0] u_in.u_pool.eng_line0[0]
connect -nounset -set probe_eng_line0[83:42] u_in.u_pool.eng_line0[1]
connect -nounset -set probe_eng_line0[125:84] u_in.u_pool.eng_line0[2]
connect -nounset -set probe_eng_line0[167:126] u_in.u_pool.eng_line0[3]
connect -nounset -set probe_eng_line0[209:168] u_in.u_pool.eng_line0[4]
connect -nounset -set probe_eng_line0[251:210] u_in.u_pool.eng_line0[5]
connect -nounset -set probe_eng_line0[293:252] u_in.u_pool.eng_line0[6]
connect -nounset -set probe_eng_line0[335:294] u_in.u_pool.eng_line0[7]
connect -nounset -set probe_eng_line1[41:0] u_in.u_pool.eng_line1[0]
connect -nounset -set probe_eng_line1[83:42] u_in.u_pool.eng_line1[1]
connect -nounset -set probe_eng_line1[125:84] u_in.u_pool.eng_line1[2]
connect -nounset -set probe_eng_line1[167:126] u_in.u_pool.eng_line1[3]
connect -nounset -set probe_eng_line1[209:168] u_in.u_pool.eng_line1[4]
connect -nounset -set probe_eng_line1[251:210] u_in.u_pool.eng_line1[5]
connect -nounset -set probe_eng_line1[293:252] u_in.u_pool.eng_line1[6]
connect -nounset -set probe_eng_line1[335:294] u_in.u_pool.eng_line1[7]
connect -nounset -set probe_eng_rqid[2:0] u_in.u_pool.eng_rqid[0]
connect -nounset -set probe_eng_rqid[5:3] u_in.u_pool.eng_rqid[1]
connect -nounset -set probe_eng_rqid[8:6] u_in.u_pool.eng_rqid[2]
connect -nounset -set probe_eng_rqid[11:9] u_in.u_pool.eng_rqid[3]
connect -nounset -set probe_eng_rqid[14:12] u_in.u_pool.eng_rqid[4]
connect -nounset -set probe_eng_rqid[17:15] u_in.u_pool.eng_rqid[5]
connect -nounset -set probe_eng_rqid[20:18] u_in.u_pool.eng_rqid[6]
connect -nounset -set probe_eng_rqid[23:21] u_in.u_pool.eng_rqid[7]
connect -nounset -set probe_eng_op[3:0] u_in.u_pool.eng_op[0]
connect -nounset -set probe_eng_op[7:4] u_in.u_pool.eng_op[1]
connect -nounset -set probe_eng_op[11:8] u_in.u_pool.eng_op[2]
connect -nounset -set probe_eng_op[15:12] u_in.u_pool.eng_op[3]
connect -nounset -set probe_eng_op[19:16] u_in.u_pool.eng_op[4]
connect -nounset -set probe_eng_op[23:20] u_in.u_pool.eng_op[5]
connect -nounset -set probe_eng_op[27:24] u_in.u_pool.eng_op[6]
connect -nounset -set probe_eng_op[31:28] u_in.u_pool.eng_op[7]

prep -top sch_fau_alloc_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
rtl/include rtl/include
rtl/common rtl/common
rtl/fau rtl/fau
formal/fau_alloc/sch_fau_alloc_formal.sv formal/fau_alloc/sch_fau_alloc_formal.sv
