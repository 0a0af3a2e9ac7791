# m27: reset value of sch_bfs_end_bucket

# Every register starts at zero on both sides and the reset stays a free
# input, so the proof covers every trace that starts with a reset.
[gold]
read_slang --empty-blackboxes -f @GOLD@ @BOXES@ --top sch_bfs
prep -top sch_bfs
memory_map
async2sync
setundef -init -zero

[gate]
read_slang --empty-blackboxes -f @GATE@ @BOXES@ --top sch_bfs
prep -top sch_bfs
memory_map
async2sync
setundef -init -zero

# Leave the end bucket and the found flags that guard its reads unmatched
[match *]
gold-nomatch *end_bucket*
gate-nomatch *end_bucket*
gold-nomatch *_found
gate-nomatch *_found

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
