# m23: reset value of sch_fau_slot_id

[gold]
read_slang --empty-blackboxes -f @GOLD@ @BOXES@ --top sch_fau_host
prep -top sch_fau_host
memory_map
async2sync

[gate]
read_slang --empty-blackboxes -f @GATE@ @BOXES@ --top sch_fau_host
prep -top sch_fau_host
memory_map
async2sync

# Leave the slot IDs and the busy flags that guard their reads unmatched
[match *]
gold-nomatch *slot_id*
gate-nomatch *slot_id*
gold-nomatch *slot_busy*
gate-nomatch *slot_busy*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
