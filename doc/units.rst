Unit interfaces
===============

Units exchange packed structs from ``ang_pkg`` over valid/ready channels. A
channel named ``x`` has ``x_valid``, ``x_ready`` and the payload ``x``. The
payload is stable and valid stays asserted until the handshake. A channel
without ready is a fixed-latency result that the receiver must take in the
cycle it is valid. Byte ``k`` of a line, block or key is held in bits
``8k+7:8k`` everywhere, as on the AXI data bus.

ang_aes
-------

The unit holds 64 key slots and the integrity key, four data lanes that
together take one 512-bit line per cycle, and one pad lane that takes one
128-bit block per cycle. Every stage computes one AES round, with the round
key expanded on the fly beside it.

Key slots
~~~~~~~~~

``key_load`` writes slot ``key_id`` with ``data_key`` (K1), ``tweak_key`` (K2)
and the size ``aes256``. An AES-128 key uses bytes 0 to 15 of each field. The
unit computes the decryption start key (the last round keys) after the
handshake and stores it beside K1, so ``key_load_ready`` is deasserted for a
few cycles after a load. ``key_zero`` clears one slot. After reset every slot
is cleared by a sweep of one slot per cycle, and ``keys_ready`` is asserted
when the sweep has finished. Loads and zeroization wait for the sweep.

``integrity_key`` loads Ki (AES-128). The unit then computes H = AES_Ki(0)
on the pad lane and presents it on ``hash_key`` for one cycle with
``hash_key_valid``, 13 cycles after the handshake, or up to 4 cycles later
when AES-256 pad requests were issued just before. ``integrity_key_ready`` is
low from the handshake until ``hash_key_valid``, and ``pad_req_ready`` is low
while H waits to be issued. Pad requests under Ki ignore their key ID.

=====================================  ==========================
figure                                 cycles
=====================================  ==========================
reset sweep, until ``keys_ready``      64
``key_load_ready`` low after a load    10 (AES-128), 13 (AES-256)
``key_zero_ready`` low                 while a load is expanded
=====================================  ==========================

Ready may depend on valid and on the key ID of the request, because the
result-cycle check reads the slot's key size.

A request to a slot that was never loaded or was zeroized computes with an
all-zero AES-128 key, in both directions. Software must never use such a slot, and the policy refuses it.

Data lanes
~~~~~~~~~~

A line operation is issued in two cycles. In cycle c the ``lane_issue``
handshake carries the operation and the key ID, and the key RAM is read. In
cycle c+1 ``lane_payload`` carries the line, the XTS tweak T and a tag. The
payload input is sampled exactly one cycle after every issue handshake and
has no valid of its own.

=================  ==========================================================
operation          result
=================  ==========================================================
LaneXtsEncrypt     XTS encryption of the four blocks with K1. Block j uses
                   T·α^j, with T given already encrypted under K2
LaneXtsDecrypt     XTS decryption, the inverse of the above
LaneEcbEncrypt     each block encrypted alone with K1 (keystream). The tweak
                   is ignored
=================  ==========================================================

The result appears on ``lane_result`` in cycle c+Nr+1, where Nr is 10 for
AES-128 and 14 for AES-256 keys. The result is driven from the last round
without a register, so the receiver registers it. Operations of both key
sizes share the lanes, so ``lane_issue_ready`` is deasserted for a request
whose result cycle is already taken by an earlier operation of the other
size. No other stall exists, and results leave in the order of their result
cycles.

Pad lane
~~~~~~~~

A ``pad_req`` handshake carries one block, the key selection (K2 of
``key_id``, or Ki) and a tag. The encrypted block appears on ``pad_rsp``, from
a register, exactly Nr+2 cycles after the handshake. Ki is an AES-128 key.
``pad_req_ready`` is deasserted only for a result-cycle conflict between key
sizes and while H is being computed.

ang_mac
-------

``hash_key`` gives H. The unit computes H^2, H^3 and H^4 in its multipliers,
with ``req_ready`` and ``hash_key_ready`` low for six cycles after the
``hash_key_valid`` pulse, and high again in the seventh. Requests before the
first ``hash_key`` are not accepted. A request accepted in the cycle of the
pulse is hashed under the previous H.

A request carries a 512-bit line, a 128-bit mask, a 56-bit expected tag and a
tag of the requester. Two cycles after the handshake ``mac_rsp`` returns:

===========  ================================================================
field        value
===========  ================================================================
value        GHASH_H(C0, C1, C2, C3) xor mask, where Cj is bytes 16j to
             16j+15 of the line, GCM bit order, starting from zero and with
             no length block, so the hash is C0·H^4 + C1·H^3 + C2·H^2 + C3·H
tag56        bytes 0 to 6 of value
match        tag56 equals the expected tag
===========  ================================================================

The mask is the Carter-Wegman pad for a counter-mode check, the
address-bound block for a write-once or table line (whose value then goes to
the pad lane), or zero. The unit accepts one request per cycle and never
stalls once the powers are ready.
