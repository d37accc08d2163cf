// Assertion macros shared by every module

`ifndef AQF_ASSERT_SVH
`define AQF_ASSERT_SVH

`ifdef SYNTHESIS
`define AQF_ASSERT(name, prop, clk, rst_n)
`define AQF_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define AQF_ASSERT_KNOWN(name, sig, clk, rst_n)
`define AQF_ASSERT_NEVER_FULL_PUSH(name, push, full, clk, rst_n)
`define AQF_ASSERT_INIT(name, cond)
`else

// Concurrent property checked every cycle outside reset
`define AQF_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[%0t] %m: assertion %s failed", $time, `"name`");

// A valid that is not yet taken stays up with its data unchanged
`define AQF_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
      ((valid) && !(ready)) |=> (valid)) \
    else $error("[%0t] %m: %s dropped valid before ready", $time, `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
      ((valid) && !(ready)) |=> $stable(data)) \
    else $error("[%0t] %m: %s changed data before ready", $time, `"name`");

// No X on a control signal outside reset
`define AQF_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("[%0t] %m: %s is unknown", $time, `"name`");

// Push into a full queue
`define AQF_ASSERT_NEVER_FULL_PUSH(name, push, full, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !((push) && (full))) \
    else $error("[%0t] %m: %s pushed while full", $time, `"name`");

// Elaboration-time parameter check
`define AQF_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

`endif

`endif
