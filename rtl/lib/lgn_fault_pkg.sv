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

  typedef struct {
    int unsigned ram_id;
    int unsigned row;
    int unsigned bit_index;
  } flip_t;

  flip_t pending[$];

  function automatic int unsigned ram_id(input int unsigned slice, input ram_kind_e kind,
                                         input int unsigned bank);
    return slice * SLICE_STRIDE + int'(kind) * KIND_STRIDE + bank;
  endfunction

  // Queue one flip of a stored bit, applied by the model at its next clock edge.
  function automatic void flip(input int unsigned ram_index, input int unsigned row,
                               input int unsigned bit_index);
    flip_t entry;
    entry.ram_id = ram_index;
    entry.row = row;
    entry.bit_index = bit_index;
    pending.push_back(entry);
  endfunction

  function automatic int unsigned pending_count();
    return pending.size();
  endfunction

endpackage

`endif
