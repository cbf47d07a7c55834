[tasks]
order
cl

[options]
mode prove
order: depth 4
cl: depth 4

[engines]
smtbmc yices

[script]
order: read_slang -I . ml_ram_1r1w.v ml_sched_queue.v ml_sched_cmd.v ml_macro_stubs.v --top ml_sched_queue --top ml_sched_cmd
cl: read_slang -I . ml_sched_slew.v --top ml_sched_slew
proc
order: cd ml_sched_queue
order: rename u_entries_low.g_fakeregfile_64x64.u_macro ram_low
order: rename u_entries_high.g_fakeregfile_64x64.u_macro ram_high
order: cd ..
order: expose -evert -sep _ ml_sched_queue/ram_low ml_sched_queue/ram_high
order: expose ml_sched_queue/sched_queue_count ml_sched_queue/sched_queue_host_count
order: expose ml_sched_queue/sched_queue_loop_count ml_sched_queue/sched_queue_write_pointer
order: expose ml_sched_queue/sched_queue_read_pointer ml_sched_queue/sched_queue_push_s1
order: expose ml_sched_queue/sched_queue_pop_s1
order: expose ml_sched_cmd/sched_cmd_state ml_sched_cmd/sched_cmd_hold_count
order: expose ml_sched_cmd/sched_cmd_load_index ml_sched_cmd/sched_cmd_wait_count
cl: expose ml_sched_slew/sched_cl_state ml_sched_slew/sched_cl_channel
cl: expose ml_sched_slew/sched_cl_generation ml_sched_slew/sched_cl_epoch
cl: expose ml_sched_slew/sched_cl_lfsr ml_sched_slew/sched_cl_count
cl: expose ml_sched_slew/sched_cl_state1 ml_sched_slew/sched_cl_overlay
cl: expose ml_sched_slew/sched_slew_cl_run ml_sched_slew/sched_cl_deliver_s1
cl: expose ml_sched_slew/sched_slew_count ml_sched_slew/sched_slew_requested
cl: expose ml_sched_slew/sched_slew_take_s1 ml_sched_slew/sched_slew_last_s1
read_verilog -sv -formal ml_sched_props.sv
order: hierarchy -check -top ml_sched_props
cl: hierarchy -check -top ml_sched_cl_props
proc
flatten
techmap t:$shiftx t:$shift
setundef -anyseq
