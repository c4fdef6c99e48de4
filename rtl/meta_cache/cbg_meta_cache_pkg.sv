// Types and sizes shared by the modules of the metadata cache
package cbg_meta_cache_pkg;
  import cbg_pkg::*;

  localparam int unsigned OffsetW = $clog2(LineBytes);
  localparam int unsigned LineAddrW = DramAddrW - OffsetW;
  localparam int unsigned WbSlots = 8;
  localparam int unsigned WbW = $clog2(WbSlots);
  localparam int unsigned RspDepth = 16;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);

  // Write-back requests waiting for their write responses
  localparam int unsigned SyncWaiters = 8;
  localparam int unsigned SyncW = $clog2(SyncWaiters);
  localparam int unsigned SweepWaiters = 8;

  // Reads and writes of a domain without room for a miss, per port
  localparam int unsigned WaitDepth = 4;
  localparam int unsigned WaitW = $clog2(WaitDepth);

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [WbSlots-1:0] wb_mask_t;

  typedef enum logic [2:0] {
    OpClient,
    OpReplay,
    OpFill,
    OpVictim,
    OpClean
  } op_e;

  // A parked MSHR belongs to a domain at its cap and has neither way nor fetch
  typedef enum logic [1:0] {
    MshrWaitWay,
    MshrFetch,
    MshrDrain,
    MshrParked
  } mshr_state_e;

endpackage
