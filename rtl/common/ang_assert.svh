`ifndef ANG_ASSERT_SVH
`define ANG_ASSERT_SVH

// concurrent checks use the enclosing module's clk_i and rst_ni; synthesis
// runs with ANG_SYNTHESIS defined and sees none of them
`ifndef ANG_SYNTHESIS

`define ANG_ASSERT(__name, __prop) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) (__prop)) \
    else $error("assertion %s failed in %m", `"__name`");

`define ANG_ASSUME(__name, __prop) \
  __name: assume property (@(posedge clk_i) disable iff (!rst_ni) (__prop)) \
    else $error("assumption %s failed in %m", `"__name`");

`define ANG_COVER(__name, __prop) \
  __name: cover property (@(posedge clk_i) disable iff (!rst_ni) (__prop));

`define ANG_ASSERT_KNOWN(__name, __sig) \
  `ANG_ASSERT(__name, !$isunknown(__sig))

// valid stays up and payload stays put until the handshake
`define ANG_ASSERT_HANDSHAKE(__name, __valid, __ready, __payload) \
  `ANG_ASSERT(__name``_hold, (__valid) && !(__ready) |=> (__valid)) \
  `ANG_ASSERT(__name``_stable, (__valid) && !(__ready) |=> $stable(__payload)) \
  `ANG_ASSERT(__name``_known, !$isunknown(__valid))

`define ANG_ASSERT_ONEHOT0(__name, __vec) \
  `ANG_ASSERT(__name, $onehot0(__vec))

`define ANG_ASSERT_INIT(__name, __cond) \
  initial begin : __name \
    if (!(__cond)) $error("elaboration check %s failed in %m", `"__name`"); \
  end

`else

`define ANG_ASSERT(__name, __prop)
`define ANG_ASSUME(__name, __prop)
`define ANG_COVER(__name, __prop)
`define ANG_ASSERT_KNOWN(__name, __sig)
`define ANG_ASSERT_HANDSHAKE(__name, __valid, __ready, __payload)
`define ANG_ASSERT_ONEHOT0(__name, __vec)
`define ANG_ASSERT_INIT(__name, __cond)

`endif

`endif
