// ============================================================================
// rbd_regs_dpi_pkg.sv : register header access through DPI
// ============================================================================

package rbd_regs_dpi_pkg;

  // ==========================================================================
  // Header imports
  // ==========================================================================

  typedef enum int {
    ACCESS_RO  = 0,
    ACCESS_RW  = 1,
    ACCESS_W1C = 2,
    ACCESS_W1S = 3,
    ACCESS_WO  = 4
  } access_e;

  import "DPI-C" function int rbd_regs_count();
  import "DPI-C" function string rbd_regs_name(input int index);
  import "DPI-C" function int rbd_regs_address(input int index);
  import "DPI-C" function int rbd_regs_spec_address(input int index);
  import "DPI-C" function int rbd_regs_access(input int index);
  import "DPI-C" function int unsigned rbd_regs_reset(input int index);
  import "DPI-C" function int unsigned rbd_regs_mask(input int index);
  import "DPI-C" function int unsigned rbd_regs_minimum(input int index);
  import "DPI-C" function int unsigned rbd_regs_maximum(input int index);
  import "DPI-C" function int rbd_regs_find(input string name);
  import "DPI-C" function int rbd_regs_errlog(input int slot, input int word);
  import "DPI-C" function int rbd_regs_stats(input int carrier, input int outcome);
  import "DPI-C" function int rbd_regs_plan(input int active, input int plan_entry, input int word);
  import "DPI-C" function longint unsigned rbd_regs_constant(input string name);
  import "DPI-C" function int rbd_regs_misses();

  // ==========================================================================
  // Lookups
  // ==========================================================================

  function automatic logic [15:0] address_of(string name);
    int index = rbd_regs_find(name);
    if (index < 0) $fatal(1, "register %s is not in the header table", name);
    return 16'(rbd_regs_address(index));
  endfunction

  function automatic logic [63:0] constant(string name);
    return 64'(rbd_regs_constant(name));
  endfunction

  // Field of a word by the header's mask and shift, name without suffix
  function automatic int unsigned field(logic [63:0] value, string name);
    logic [63:0] mask = constant({name, "_MASK"});
    logic [63:0] shift = constant({name, "_SHIFT"});
    return int'((value & mask) >> shift);
  endfunction

  function automatic logic [63:0] place(int unsigned value, string name);
    logic [63:0] mask = constant({name, "_MASK"});
    logic [63:0] shift = constant({name, "_SHIFT"});
    return (64'(value) << shift) & mask;
  endfunction

endpackage
