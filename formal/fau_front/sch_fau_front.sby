[tasks]
far_prove far
far_cover far
host_prove host
host_cover host

[options]
far_prove: mode prove
host_prove: mode prove
far_prove: depth 4
host_prove: depth 8
far_cover: mode cover
host_cover: mode cover
far_cover: depth 24
host_cover: depth 24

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
proc
flatten
memory_map

# Merge the frontend's aliases first, because connect -set would cut a
# probe's alias off its driver
setattr -set keep 1 w:dut.sch_fau_*
opt_clean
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
setattr -unset keep w:dut.sch_fau_*
check -assert
far: prep -top sch_fau_front_far
host: prep -top sch_fau_front_host
opt -fast
setundef -undriven -anyseq

[files]
rtl/include rtl/include
rtl/common rtl/common
rtl/fau rtl/fau
formal/fau_front/sch_fau_front_far.sv formal/fau_front/sch_fau_front_far.sv
formal/fau_front/sch_fau_front_host.sv formal/fau_front/sch_fau_front_host.sv
