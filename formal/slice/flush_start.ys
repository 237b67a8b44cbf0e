# Warm cycles of lgn_slice_flush_fv with the tag, replacement and line buffer RAMs as flops
memory_map lgn_slice_flush_fv/u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q lgn_slice_flush_fv/u_slice.u_tag_pipe.u_repl.u_ram.g_flops.mem_q
memory_map lgn_slice_flush_fv/u_slice.u_line_buffer.g_bank*.u_ram.g_flops.mem_q
sim -clock clk_i -n 12 -w

# Line buffer rows
# Stale rows start at zero. A write-back that read a row before its victim beats were
# written would then send a zero in the followed lane.
setundef -zero -init lgn_slice_flush_fv/w:u_slice.u_line_buffer.g_bank*.u_ram.g_flops.mem_q* %ci1

# Symbolic start
# The RAM rows, the occupancy flops and the walk state of the maintenance engine lose the
# values of the sweep. After async2sync a register with a reset is the flop behind the
# reset mux, so it is found from the register's name.
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_tag_pipe.u_tag_ram.g_flops.mem_q* lgn_slice_flush_fv/w:u_slice.u_tag_pipe.u_repl.u_ram.g_flops.mem_q*
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_tag_pipe.u_repl.u_part.occ_q %ci2:+$mux[A,B,Y] lgn_slice_flush_fv/a:init %i
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_maint.phase_q %ci2:+$mux[A,B,Y] lgn_slice_flush_fv/a:init %i
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_maint.job_q %ci2:+$mux[A,B,Y] lgn_slice_flush_fv/a:init %i
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_maint.cur_set_q %ci2:+$mux[A,B,Y] lgn_slice_flush_fv/a:init %i
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_maint.cur_way_q %ci2:+$mux[A,B,Y] lgn_slice_flush_fv/a:init %i
setattr -unset init lgn_slice_flush_fv/w:u_slice.u_maint.cur_done_q %ci2:+$mux[A,B,Y] lgn_slice_flush_fv/a:init %i

# Data array decoders
# The data array RAMs are cut, and the harness constrains the decoder outputs instead
cutpoint lgn_slice_flush_fv/w:u_slice.u_data_array.g_bank*.u_bank.g_dec*.u_dec.*_o
