[tasks]
far_prove
far_cover

[options]
far_prove: mode prove
far_prove: depth 4
far_cover: mode cover
far_cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -Irtl/include rtl/common/sch_ram_1r1w.v rtl/fau/sch_fau_region.v rtl/fau/sch_fau_far.v
chparam -set FAR_TAGS 8 sch_fau_far
read_slang -Irtl/include formal/fau_front/sch_fau_front_far.sv --top sch_fau_front_far
hierarchy -top sch_fau_front_far
proc
flatten
memory_map

# Merge the frontend's aliases first, because connect -set would cut a
# probe's alias off its driver
setattr -set keep 1 w:dut.*
opt_clean
connect -set probe_live dut.sch_fau_live
connect -set probe_wptr dut.sch_fau_req_wptr
connect -set probe_rptr dut.sch_fau_req_rptr
connect -set probe_count dut.sch_fau_req_count
connect -set probe_fresh dut.sch_fau_req_fresh_slot
connect -set probe_owned dut.sch_fau_req_owned
connect -set probe_mem0 dut.sch_fau_req_mem[0]
connect -set probe_mem1 dut.sch_fau_req_mem[1]
connect -set probe_mem2 dut.sch_fau_req_mem[2]
connect -set probe_mem3 dut.sch_fau_req_mem[3]
connect -set probe_tag_valid dut.sch_fau_req_tag_valid
connect -set probe_qtag0 dut.sch_fau_req_tag[0]
connect -set probe_qtag1 dut.sch_fau_req_tag[1]
connect -set probe_qtag2 dut.sch_fau_req_tag[2]
connect -set probe_qtag3 dut.sch_fau_req_tag[3]
connect -set probe_reuse_hold dut.sch_fau_reuse_hold
connect -set probe_reuse_ptr dut.sch_fau_reuse_ptr
connect -set probe_busy dut.sch_fau_tag_busy
connect -set probe_done dut.sch_fau_tag_done
connect -set probe_two dut.sch_fau_tag_two
connect -set probe_zero dut.sch_fau_tag_zero
connect -set probe_beat dut.sch_fau_tag_beat
connect -set probe_last0 dut.sch_fau_tag_last0
connect -set probe_above dut.sch_fau_out_above
connect -set probe_second dut.sch_fau_out_second
connect -set probe_second_tag dut.sch_fau_out_second_tag
setattr -unset keep w:dut.*
check -assert
prep -top sch_fau_front_far
opt -fast
setundef -undriven -anyseq

[files]
rtl/include rtl/include
rtl/common rtl/common
rtl/fau rtl/fau
formal/fau_front/sch_fau_front_far.sv formal/fau_front/sch_fau_front_far.sv
