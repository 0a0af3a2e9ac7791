[tasks]
cover
bmc
prove
live

[options]
cover: mode cover
cover: depth 28
bmc: mode bmc
bmc: depth 16
prove: mode prove
live: mode bmc
live: depth 52

[engines]
cover: smtbmc yices
bmc: smtbmc bitwuzla
prove: abc pdr
live: smtbmc yices

[script]
read_verilog -sv -Irtl/include rtl/common/sch_ram_sp.v rtl/common/sch_ram_1r1w.v rtl/common/sch_fifo.v rtl/fau/*.v
chparam -set LINES 8 -set SET_WAYS 4 -set LCT_ENTRIES 4 -set HOST_RESERVE 2 -set FAR_TAGS 8 -set HOST_SLOTS 4 -set RIDS 8 -set ENG_RSP_BEATS 4 -set MOVE_SLOTS 2 sch_fau
cover: read_slang -Irtl/include -D QUICK_COVER -D NO_PROGRESS formal/fau/sch_fau_formal.sv --top sch_fau_formal
bmc: read_slang -Irtl/include -D NO_PROGRESS formal/fau/sch_fau_formal.sv --top sch_fau_formal
prove: read_slang -Irtl/include -D NO_PROGRESS formal/fau/sch_fau_formal.sv --top sch_fau_formal
live: read_slang -Irtl/include formal/fau/sch_fau_formal.sv --top sch_fau_formal
hierarchy -top sch_fau_formal
proc
flatten

# Abstract datapath: free compare and ECC results. Stop if a cut net is
# renamed, because the cut would silently vanish.
select -assert-count 5 w:dut.u_dp.u_op.key_equal w:dut.u_dp.u_op.slot_equal w:dut.u_dp.u_op.dest_empty w:dut.u_dp.s1_word_corrected w:dut.u_dp.s1_word_uncorrectable
select -clear
cutpoint w:dut.u_dp.u_op.key_equal w:dut.u_dp.u_op.slot_equal w:dut.u_dp.u_op.dest_empty
cutpoint w:dut.u_dp.s1_word_corrected w:dut.u_dp.s1_word_uncorrectable

connect -set probe_alloc_valid dut.sch_fau_alloc_valid
connect -set probe_alloc_rqid dut.sch_fau_alloc_rqid
connect -set probe_alloc_pair dut.sch_fau_alloc_pair
connect -set probe_alloc_move dut.sch_fau_alloc_move
connect -set probe_alloc_line0 dut.sch_fau_alloc_line0
connect -set probe_alloc_line1 dut.sch_fau_alloc_line1
connect -set probe_exec_valid dut.sch_fau_exec_valid
connect -set probe_dp_exec_ready dut.sch_fau_dp_exec_ready
connect -set probe_exec_op dut.sch_fau_exec_op
connect -set probe_exec_rqid dut.sch_fau_exec_rqid
connect -set probe_exec_pair dut.sch_fau_exec_pair
connect -set probe_exec_line0 dut.sch_fau_exec_line0
connect -set probe_exec_line1 dut.sch_fau_exec_line1
connect -set probe_release_valid dut.sch_fau_dp_release_valid
connect -set probe_release_rqid dut.sch_fau_dp_release_rqid
connect -set probe_word_corrected dut.u_dp.s1_word_corrected
connect -set probe_word_uncorrectable dut.u_dp.s1_word_uncorrectable
prep -top sch_fau_formal
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

# Keep only the cone of the properties, bit by bit
splitcells
splitnets -driver
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

# Lower to gates for the AIGER engines, which take no undefined bits
prove: techmap
prove: opt -fast
prove: setundef -undriven -anyseq
prove: setundef -anyseq

[files]
rtl/include rtl/include
rtl/common rtl/common
rtl/fau rtl/fau
formal/fau/sch_fau_formal.sv formal/fau/sch_fau_formal.sv
