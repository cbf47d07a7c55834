[tasks]
stream
reach
bounded

[options]
stream: mode prove
stream: depth 3
reach: mode cover
reach: depth 80
bounded: mode bmc
bounded: depth 24

[engines]
smtbmc yices

[script]
read_slang -I . ml_ram_sp_flat.v ml_sched_buffer.v ml_sched_seq.v ml_sched_chan.v --top ml_sched_buffer --top ml_sched_seq --top ml_sched_chan
proc
cd ml_sched_buffer
rename u_buffer_ram.storage ram_storage
rename u_buffer_ram.read_data ram_read_data
cd ..
expose ml_sched_buffer/ram_storage ml_sched_buffer/ram_read_data
expose ml_sched_buffer/sched_buf_write ml_sched_buffer/sched_buf_write_address
expose ml_sched_buffer/sched_buf_full ml_sched_buffer/sched_buf_fill ml_sched_buffer/sched_buf_hold
expose ml_sched_buffer/sched_buf_pending ml_sched_buffer/sched_buf_pending_last
expose ml_sched_buffer/sched_buf_ready ml_sched_buffer/sched_buf_ready_block
expose ml_sched_buffer/sched_buf_pass_half ml_sched_buffer/sched_buf_read_s1
expose ml_sched_buffer/sched_buf_word_s2
expose ml_sched_seq/sched_seq_state ml_sched_seq/sched_seq_count ml_sched_seq/sched_seq_channel_r
expose ml_sched_seq/sched_seq_started ml_sched_seq/sched_seq_in_engine_r ml_sched_seq/sched_seq_block
expose ml_sched_chan/sched_chan_states ml_sched_chan/sched_chan_overrun
expose ml_sched_chan/sched_chan_activated ml_sched_chan/sched_chan_start
read_verilog -sv -formal -I . ml_sched_stream_props.sv
hierarchy -check -top ml_sched_stream_props
proc
flatten
techmap t:$shiftx t:$shift
setundef -anyseq
