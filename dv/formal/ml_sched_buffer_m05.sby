[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . ml_ram_sp.v ml_sched_buffer.v ml_sched_buffer_m05.v ml_macro_stubs.v --top ml_sched_buffer --top ml_sched_buffer_m05
proc
cd ml_sched_buffer
rename u_buffer_ram.g_fakeram7_256x32.u_macro ram
cd ..
cd ml_sched_buffer_m05
rename u_buffer_ram.g_fakeram7_256x32.u_macro ram
cd ..
expose -evert -sep _ ml_sched_buffer*/ram
expose ml_sched_buffer*/sched_buf_full
expose ml_sched_buffer*/sched_buf_fill
expose ml_sched_buffer*/sched_buf_hold
expose ml_sched_buffer*/sched_buf_pending
expose ml_sched_buffer*/sched_buf_pending_last
expose ml_sched_buffer*/sched_buf_write_address
expose ml_sched_buffer*/sched_buf_ready
expose ml_sched_buffer*/sched_buf_ready_block
expose ml_sched_buffer*/sched_buf_pass_half
expose ml_sched_buffer*/sched_buf_ending_r
expose ml_sched_buffer*/sched_buf_overruns
expose ml_sched_buffer*/sched_buf_overrun_pulse
expose ml_sched_buffer*/sched_buf_read_s1
expose ml_sched_buffer*/sched_buf_word_s2
read_verilog -sv -formal ml_sched_buffer_m05_miter.sv
hierarchy -check -top ml_sched_buffer_m05_miter
proc
flatten
techmap t:$shiftx t:$shift
setundef -anyseq


