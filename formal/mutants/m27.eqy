# m27: reset value of sch_bfs_end_bucket

[gold]
read_slang --empty-blackboxes -f @GOLD@ @BOXES@ --top sch_bfs
prep -top sch_bfs
memory_map
async2sync

[gate]
read_slang --empty-blackboxes -f @GATE@ @BOXES@ --top sch_bfs
prep -top sch_bfs
memory_map
async2sync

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
