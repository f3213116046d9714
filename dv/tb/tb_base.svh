// Shared testbench state, reporting and randomness

typedef bit [47:0] baddr_t;

longint unsigned cycle;
bit in_reset = 1'b1;
int error_count;
int error_print_limit = 40;
bit quiet;
bit trace;

// The L1 hands every release store and atomic with lanes back for its
// release step, so the CU model fails lanes done before a reissue beat
bit releases_reissued = 1'b1;

// Port behaviour around reset, reported by the reset test
string reset_findings[$];
bit reset_ready_seen;
string test_name = "";

// Phase of the test, which the watchdog names and holds to its own cycle
// limit (0 leaves only the test's max_cycles)
string phase_name = "start";
longint unsigned phase_start;
longint unsigned phase_limit;

function automatic void set_phase(string name, longint unsigned limit = 0);
  phase_name  = name;
  phase_start = cycle;
  phase_limit = limit;
endfunction

function automatic void tb_error(string msg);
  error_count++;
  if (quiet) return;
  if (error_count <= error_print_limit) $display("ERROR cycle %0d: %s", cycle, msg);
  else if (error_count == error_print_limit + 1) $display("ERROR further errors not printed");
  if ($test$plusargs("stop_on_error")) $fatal(1, "stopped at the first error");
endfunction

function automatic void tb_note(string msg);
  $display("NOTE  cycle %0d: %s", cycle, msg);
endfunction

function automatic int unsigned urange(int unsigned low, int unsigned high);
  if (high <= low) return low;
  return low + ($urandom % (high - low + 1));
endfunction

function automatic bit chance(int unsigned percent);
  return ($urandom % 100) < percent;
endfunction

function automatic string scope_name(scope_e scope);
  case (scope)
    SCOPE_WAVEFRONT: return "wf";
    SCOPE_WORKGROUP: return "wg";
    SCOPE_DEVICE:    return "dev";
    default:         return "sys";
  endcase
endfunction

// Backing store for all memory ports and the host
class tb_store;
  byte unsigned data[baddr_t];

  // Unwritten memory holds a pattern of its address so that stale and
  // misrouted data show up as wrong values.
  static function byte unsigned init_byte(baddr_t addr);
    bit [63:0] mixed;
    mixed = (64'(addr) * 64'h9E37_79B9_7F4A_7C15) >> 29;
    return mixed[7:0];
  endfunction

  function byte unsigned read(baddr_t addr);
    if (data.exists(addr)) return data[addr];
    return init_byte(addr);
  endfunction

  function void write(baddr_t addr, byte unsigned value);
    data[addr] = value;
  endfunction
endclass
