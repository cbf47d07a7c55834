[tasks]
ring
axim

[options]
mode prove
ring: depth 14
axim: depth 3

[engines]
smtbmc yices

[script]
read_slang -I . ml_host_ring.v ml_host_axim.v --top ml_host_ring --top ml_host_axim
proc
expose ml_host_ring/ring_enable ml_host_ring/ring_halted ml_host_ring/ring_size
expose ml_host_ring/ring_read ml_host_ring/ring_write ml_host_ring/ring_drops
expose ml_host_ring/ring_inflight ml_host_ring/ring_discard ml_host_ring/ring_alloc_next
expose ml_host_axim/issue_push ml_host_axim/issue_address_pointer ml_host_axim/issue_ring
expose ml_host_axim/issue_address ml_host_axim/axim_address ml_host_axim/axim_outstanding
ring: read_verilog -sv -formal ml_host_props.sv
axim: read_verilog -sv -formal ml_host_props.sv
ring: hierarchy -check -top ml_host_ring_props
axim: hierarchy -check -top ml_host_axim_props
proc
flatten
techmap t:$shiftx t:$shift
setundef -anyseq
