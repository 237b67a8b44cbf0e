// Bit-flip queue for the behavioural RAM models, simulation only.
`ifndef SYNTHESIS

package lgn_fault_pkg;

  // RAM KINDS
  typedef enum int unsigned {
    RAM_TAG  = 0,
    RAM_REPL = 1,
    RAM_DATA = 2,
    RAM_LBUF = 3
  } ram_kind_e;

  localparam int unsigned SLICE_STRIDE = 256;
  localparam int unsigned KIND_STRIDE = 16;

  // The queue is kept in C so that every hierarchical block sees the same one
  localparam longint QUEUED_ANY = 64'h7fff_ffff_ffff_ffff;

  import "DPI-C" function void lgn_fault_push(
    input int ram_id,
    input int row,
    input int bit_index,
    input longint queued_at
  );
  import "DPI-C" function int lgn_fault_count();
  import "DPI-C" function int lgn_fault_take(
    input  int     ram_id,
    input  longint queued_before,
    output int     row,
    output int     bit_index
  );

  function automatic int unsigned ram_id(input int unsigned slice, input ram_kind_e kind,
                                         input int unsigned bank);
    return slice * SLICE_STRIDE + int'(kind) * KIND_STRIDE + bank;
  endfunction

  // Queue one flip of a stored bit, applied by the model at its next clock edge.
  function automatic void flip(input int unsigned ram_index, input int unsigned row,
                               input int unsigned bit_index);
    lgn_fault_push(int'(ram_index), int'(row), int'(bit_index), longint'($time));
  endfunction

  function automatic int unsigned pending_count();
    return int'(lgn_fault_count());
  endfunction

  // Remove one flip queued for ram_index before the time queued_before, returning 0 when
  // none is left
  function automatic bit take(input int unsigned ram_index, input longint queued_before,
                              output int unsigned row, output int unsigned bit_index);
    int taken_row;
    int taken_bit;
    bit found;
    found = lgn_fault_take(int'(ram_index), queued_before, taken_row, taken_bit) != 0;
    row = int'(taken_row);
    bit_index = int'(taken_bit);
    return found;
  endfunction

endpackage

`endif
