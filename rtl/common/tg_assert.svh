// Assertion macros used by every RTL module
`ifndef TG_ASSERT_SVH
`define TG_ASSERT_SVH

`ifndef SYNTHESIS
`define TG_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`define TG_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");
`define TG_ASSERT_ONEHOT0(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sig)) \
    else $error("%m: %s is not one-hot", `"name`");
`define TG_ASSERT_STABLE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("%m: %s dropped or changed before ready", `"name`");
`else
`define TG_ASSERT(name, prop)
`define TG_ASSERT_KNOWN(name, sig)
`define TG_ASSERT_ONEHOT0(name, sig)
`define TG_ASSERT_STABLE(name, valid, ready, payload)
`endif

// Elaboration-time parameter check
`define TG_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: %s", `"name`"); \
  end

`endif
