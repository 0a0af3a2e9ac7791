[tasks]
cover
bmc
prove
live
live_prove

[options]
cover: mode cover
cover: depth 18
bmc: mode bmc
bmc: depth 22
prove: mode prove
prove: depth 3
live: mode bmc
live: depth 18
live_prove: mode prove
live_prove: depth 3

[engines]
~bmc: smtbmc yices
bmc: smtbmc bitwuzla

[script]
# Elaborate the scheduler at the proof sizes only. Without -defer the
# frontend first builds it with 256 ways, which took minutes.
read_verilog -defer -sv -Irtl/include rtl/common/sch_fifo.v rtl/fau/sch_fau_sched.v rtl/fau/sch_fau_sched_way.v rtl/fau/sch_fau_sched_link.v rtl/fau/sch_fau_sched_fill.v rtl/fau/sch_fau_sched_pick.v
chparam -set LINES 8 -set RIDS 8 sch_fau_sched
hierarchy -top sch_fau_sched
rename -top sch_fau_sched
cover: read_slang -Irtl/include -D PROGRESS -D QUICK_COVER -D SMALL_LOAD formal/fau_sched/sch_fau_sched_formal.sv --top sch_fau_sched_formal
bmc: read_slang -Irtl/include -D PROGRESS -D QUICK_COVER -D SMALL_LOAD formal/fau_sched/sch_fau_sched_formal.sv --top sch_fau_sched_formal
prove: read_slang -Irtl/include -D HELPERS formal/fau_sched/sch_fau_sched_formal.sv --top sch_fau_sched_formal
live: read_slang -Irtl/include -D PROGRESS -D SMALL_LOAD -D BOUND_ONLY formal/fau_sched/sch_fau_sched_formal.sv --top sch_fau_sched_formal
live_prove: read_slang -Irtl/include -D PROGRESS -D HELPERS -D SMALL_LOAD formal/fau_sched/sch_fau_sched_formal.sv --top sch_fau_sched_formal
hierarchy -top sch_fau_sched_formal
proc
flatten
memory_map

# Tie the probes to the scheduler
connect -nounset -set probe_s1_valid dut.s1_valid
connect -nounset -set probe_s1_wrback dut.s1_wrback
connect -nounset -set probe_s1_way dut.s1_way
connect -nounset -set probe_s1_partner dut.s1_partner
connect -nounset -set probe_way_err dut.fail_err_flat
connect -nounset -set probe_s1_gap dut.s1_gap
connect -nounset -set probe_s1_rq dut.s1_rq
connect -nounset -set probe_s1_pair dut.s1_pair
connect -nounset -set probe_s1_move dut.s1_move
connect -nounset -set probe_s1_way0 dut.s1_way0
connect -nounset -set probe_s1_way1 dut.s1_way1
connect -nounset -set probe_s1_ways dut.s1_ways
connect -nounset -set probe_s1_go dut.s1_go
connect -nounset -set probe_dirty dut.dirty
connect -nounset -set probe_wrback_pend dut.wrback_pend
connect -nounset -set probe_fill_running dut.u_fill.running
connect -nounset -set probe_fill_pend dut.fill_pend
connect -nounset -set probe_fill_sel_valid dut.u_fill.fill_sel_valid
connect -nounset -set probe_fill_sel_way dut.u_fill.fill_sel_way
connect -nounset -set probe_fill_fr_valid dut.u_fill.fr_valid
connect -nounset -set probe_fill_fr_way dut.u_fill.fr_way
connect -nounset -set probe_fill_fh_valid dut.u_fill.fh_valid
connect -nounset -set probe_fill_fh_way dut.u_fill.fh_way
connect -nounset -set probe_s1_way_mask dut.s1_way_mask
connect -nounset -set probe_s1_partner_mask dut.s1_partner_mask
connect -nounset -set probe_s1_way0_mask dut.s1_way0_mask
connect -nounset -set probe_s1_way1_mask dut.s1_way1_mask
connect -nounset -set probe_s2_valid dut.s2_valid
connect -nounset -set probe_s2_wrback dut.s2_wrback
connect -nounset -set probe_s2_move dut.s2_move
connect -nounset -set probe_s2_rq dut.s2_rq
connect -nounset -set probe_s2_way0 dut.s2_way0
connect -nounset -set probe_s2_way1 dut.s2_way1
connect -nounset -set probe_s2_ways dut.s2_ways
connect -nounset -set probe_issued_ways dut.issued_ways
connect -nounset -set probe_q_valid dut.q_valid
connect -nounset -set probe_q_head dut.q_head_flat
connect -nounset -set probe_q_tail dut.q_tail_flat
connect -nounset -set probe_q_tail_slot dut.q_tail_slot
connect -nounset -set probe_q_ready dut.q_ready_head
connect -nounset -set probe_q_held dut.q_held
connect -nounset -set probe_q_blocked dut.q_blocked
connect -nounset -set probe_q_head_pair dut.q_head_pair
connect -nounset -set probe_q_head_move dut.q_head_move
connect -nounset -set probe_q_head_way0 dut.q_head_way0_flat
connect -nounset -set probe_q_head_way1 dut.q_head_way1_flat
connect -nounset -set probe_rel_valid dut.rel_valid
connect -nounset -set probe_rel_rq dut.rel_rq
connect -nounset -set probe_rel_pair dut.rel_pair
connect -nounset -set probe_rel_way0 dut.rel_way0
connect -nounset -set probe_rel_way1 dut.rel_way1
connect -nounset -set probe_ck_valid dut.ck_valid
connect -nounset -set probe_ck_way dut.ck_way
connect -nounset -set probe_ck_slot dut.u_link.ck_slot
connect -nounset -set probe_rq_pair dut.u_link.rq_pair
connect -nounset -set probe_rq_move dut.u_link.rq_move
connect -nounset -set probe_rq_head0 dut.u_link.rq_head0
connect -nounset -set probe_rq_head1 dut.u_link.rq_head1
connect -nounset -set probe_ck_rq[2:0] dut.u_link.ck_rq[0]
connect -nounset -set probe_ck_rq[5:3] dut.u_link.ck_rq[1]
connect -nounset -set probe_ck_rq[8:6] dut.u_link.ck_rq[2]
connect -nounset -set probe_ck_rq[11:9] dut.u_link.ck_rq[3]
connect -nounset -set probe_ck_rq[14:12] dut.u_link.ck_rq[4]
connect -nounset -set probe_ck_rq[17:15] dut.u_link.ck_rq[5]
connect -nounset -set probe_rq_way0[2:0] dut.u_link.rq_way0[0]
connect -nounset -set probe_rq_way0[5:3] dut.u_link.rq_way0[1]
connect -nounset -set probe_rq_way0[8:6] dut.u_link.rq_way0[2]
connect -nounset -set probe_rq_way0[11:9] dut.u_link.rq_way0[3]
connect -nounset -set probe_rq_way0[14:12] dut.u_link.rq_way0[4]
connect -nounset -set probe_rq_way0[17:15] dut.u_link.rq_way0[5]
connect -nounset -set probe_rq_way0[20:18] dut.u_link.rq_way0[6]
connect -nounset -set probe_rq_way0[23:21] dut.u_link.rq_way0[7]
connect -nounset -set probe_rq_way1[2:0] dut.u_link.rq_way1[0]
connect -nounset -set probe_rq_way1[5:3] dut.u_link.rq_way1[1]
connect -nounset -set probe_rq_way1[8:6] dut.u_link.rq_way1[2]
connect -nounset -set probe_rq_way1[11:9] dut.u_link.rq_way1[3]
connect -nounset -set probe_rq_way1[14:12] dut.u_link.rq_way1[4]
connect -nounset -set probe_rq_way1[17:15] dut.u_link.rq_way1[5]
connect -nounset -set probe_rq_way1[20:18] dut.u_link.rq_way1[6]
connect -nounset -set probe_rq_way1[23:21] dut.u_link.rq_way1[7]
connect -nounset -set probe_rq_next0[3:0] dut.u_link.rq_next0[0]
connect -nounset -set probe_rq_next0[7:4] dut.u_link.rq_next0[1]
connect -nounset -set probe_rq_next0[11:8] dut.u_link.rq_next0[2]
connect -nounset -set probe_rq_next0[15:12] dut.u_link.rq_next0[3]
connect -nounset -set probe_rq_next0[19:16] dut.u_link.rq_next0[4]
connect -nounset -set probe_rq_next0[23:20] dut.u_link.rq_next0[5]
connect -nounset -set probe_rq_next0[27:24] dut.u_link.rq_next0[6]
connect -nounset -set probe_rq_next0[31:28] dut.u_link.rq_next0[7]
connect -nounset -set probe_rq_next1[3:0] dut.u_link.rq_next1[0]
connect -nounset -set probe_rq_next1[7:4] dut.u_link.rq_next1[1]
connect -nounset -set probe_rq_next1[11:8] dut.u_link.rq_next1[2]
connect -nounset -set probe_rq_next1[15:12] dut.u_link.rq_next1[3]
connect -nounset -set probe_rq_next1[19:16] dut.u_link.rq_next1[4]
connect -nounset -set probe_rq_next1[23:20] dut.u_link.rq_next1[5]
connect -nounset -set probe_rq_next1[27:24] dut.u_link.rq_next1[6]
connect -nounset -set probe_rq_next1[31:28] dut.u_link.rq_next1[7]

prep -top sch_fau_sched_formal
opt -fast
setundef -undriven -anyseq

# Keep only the cone of the properties
splitnets -driver
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/include rtl/include
rtl/common/sch_fifo.v rtl/common/sch_fifo.v
rtl/fau/sch_fau_sched.v rtl/fau/sch_fau_sched.v
rtl/fau/sch_fau_sched_way.v rtl/fau/sch_fau_sched_way.v
rtl/fau/sch_fau_sched_link.v rtl/fau/sch_fau_sched_link.v
rtl/fau/sch_fau_sched_fill.v rtl/fau/sch_fau_sched_fill.v
rtl/fau/sch_fau_sched_pick.v rtl/fau/sch_fau_sched_pick.v
formal/fau_sched/sch_fau_sched_formal.sv formal/fau_sched/sch_fau_sched_formal.sv
