// Walk caches with free answers, for the walk-kill proof

// The outputs are left undriven, so the proof takes any answer in every cycle. Fills and
// fence invalidations go nowhere.
module zt_wcache
  import zt_pkg::*;
  import zt_ptw_pkg::*;
`include "zt_wcache_ports.svh"
endmodule
