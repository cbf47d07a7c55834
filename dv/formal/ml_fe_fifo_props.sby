[tasks]
prove
ratio
reach

[options]
multiclock on
prove: mode prove
prove: depth 4
ratio: mode prove
ratio: depth 4
reach: mode cover
reach: depth 60

[engines]
smtbmc yices

[script]
read_slang -I . ml_sync.v ml_reset_sync.v ml_fe_fifo.v ml_fe_input.v --top ml_fe_input --top ml_reset_sync
proc
cd ml_fe_input
rename u_fifo.fe_fifo_entries fifo_entries
rename u_fifo.fe_read_addr fifo_read_addr
rename u_fifo.fe_write_ptr fifo_write_ptr
rename u_fifo.fe_read_ptr fifo_read_ptr
rename u_write_reset_sync.reset_first write_reset_first
rename u_flush_sync.sync_stage flush_stages
cd ..
expose ml_fe_input/fe_write_rst_n ml_fe_input/fe_flush ml_fe_input/fe_fifo_read
expose ml_fe_input/fe_fifo_data ml_fe_input/fifo_entries ml_fe_input/fifo_read_addr
expose ml_fe_input/fifo_write_ptr ml_fe_input/fifo_read_ptr ml_fe_input/fe_writing
expose ml_fe_input/write_reset_first ml_fe_input/flush_stages
read_verilog -sv -formal -I . ml_fe_fifo_props.sv
prove: hierarchy -check -top ml_fe_fifo_props
ratio: hierarchy -check -top ml_fe_fifo_props -chparam CLOCK_RATIO 1
reach: hierarchy -check -top ml_fe_fifo_props -chparam CLOCK_RATIO 1
proc
flatten
techmap t:$shiftx t:$shift
setundef -anyseq
