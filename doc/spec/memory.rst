Memory switch
~~~~~~~~~~~~~

The memory switch joins the five memory clients to the two AXI4 manager ports. Every request is
one 64-byte line. The switch picks the line's port from a hash of its address, queues the request
in a virtual output queue (VOQ) for that client and port, and lets a weighted round-robin matcher
decide each cycle which client sends on which port. Read data and write responses go back to the
client named in the ID. The switch never holds back a response, and it reports memory errors with
the address of the failing request.

Clients
^^^^^^^

====== ============== ======= ========================================
Client ``client_e``    Kind    Unit
====== ============== ======= ========================================
0      CLIENT_CMD     read    Command processor (command ring)
1      CLIENT_LIST    write   List writer (records, chunks, headers)
2      CLIENT_FETCH   read    Tile fetcher (headers, chunks, records)
3      CLIENT_LOAD    read    Resolve, tile loads
4      CLIENT_STORE   write   Resolve, tile stores
====== ============== ======= ========================================

A read client sends ``mem_rd_req_t`` (line address and tag) and receives one ``mem_rd_rsp_t``
per data beat. Clients 0 and 3 have one response lane and take at most one beat per cycle. The
tile fetcher has one lane per port (``fetch_rd_rsp_valid_o[p]`` and ``fetch_rd_rsp_o[p]``), and
lane p carries only beats that arrived on port p, so it can take two beats in one cycle. A write client sends ``mem_wr_req_t`` (line address, tag, 512 data bits and 64
byte strobes) and receives one ``mem_wr_rsp_t`` per line. Byte k of the line is ``data[8k+7:8k]``
with strobe ``strb[k]``. A client must keep its own tags unique among its requests in flight,
and a request is in flight from its handshake until its last read beat or its write response
has been delivered back. A client must always be able to take a response, because the switch
never stalls one.

A client's ``ready`` is high when its VOQ for the port of the offered line has room, so a full
VOQ for one port never holds back a line for the other. Because ``ready`` depends on the line
address, a client must not derive its request from ``ready`` in the same cycle. The switch takes
at most one request per client per cycle.

AXI transactions
^^^^^^^^^^^^^^^^

Every request becomes one transaction on the port its line hashes to.

========= ======================================================================
Field     Value
========= ======================================================================
ID        ``{client[2:0], tag[7:0]}``
address   line address shifted left by 6 (64-byte aligned)
len       1 (two beats)
size      5 (32 bytes per beat)
burst     INCR
cache     ``arcache`` for reads, ``awcache`` for writes, from ``AXI_ATTR``
prot      ``axprot`` from ``AXI_ATTR``
========= ======================================================================

The cache and protection fields are taken from the register when the transaction is matched to
its port. A write sends bytes 0 to 31 of the line in its first W beat (``data[255:0]``,
``strb[31:0]``) and bytes 32 to 63 in the second, which has ``wlast`` set. The W beats of a
port follow the order of its AW transactions, and a write's first W beat is never sent before
its AW handshake.

Port choice
^^^^^^^^^^^

The port of a line is the exclusive OR of six bits of its byte address::

    port = a[6] ^ a[12] ^ a[18] ^ a[24] ^ a[30] ^ a[36]

Lines 2n and 2n+1 therefore always go to different ports, so a sequential stream alternates
between the two, and a line always uses the same port. For example the lines at 0x0, 0x40, 0x80
and 0xC0 go to ports 0, 1, 0 and 1, while those at 0x1000 and 0x1040 go to ports 1 and 0.

Weighted schedule
^^^^^^^^^^^^^^^^^

Reads and writes are matched separately, reads among clients 0, 2 and 3 and writes among clients
1 and 4. Both use one schedule of 16 slots built from the ``SHAREn`` registers. Slots are handed
out in client order: client 0 owns slots 0 to s0-1, client 1 the next s1 slots, and so on, and
slots past the sum of the shares have no owner. With the reset shares (4, 3, 4, 2, 3) client 0
owns slots 0 to 3, client 1 slots 4 to 6, client 2 slots 7 to 10, client 3 slots 11 and 12 and
client 4 slots 13 to 15. The shares must add up to at most 16. A change takes effect within four
cycles. Repeating an input in the round-robin schedule in proportion to its capacity is the
iSLIP variant of the thesis *Research on an Asymmetric Switch Fabric Supporting Different Types
of Network Interfaces* (chapter 4, the improved iSLIP scheduling algorithm), used here with
client shares in place of port capacities.

Each port has a grant pointer per direction, which names a slot. In each cycle a new match
starts and runs two request-grant-accept iterations, the second one cycle after the first.

1. Request. A client requests a port when its VOQ for that port holds a line that no earlier
   match has taken, and the port has room (see below).
2. Grant. A port grants the owner of the first slot at or after its pointer, in cyclic order,
   whose owner requests it. When no client with a non-zero share requests the port, it grants
   the lowest-numbered requesting client instead.
3. Accept. A client that receives grants from both ports accepts the one its accept pointer
   names and otherwise the only one it has.
4. Second iteration. One cycle later the ports and clients left unmatched by the first
   iteration repeat steps 2 and 3 with the same pointers. A client takes part only for a port
   whose VOQ held at least two untaken lines when the first iteration looked at it, so the
   second iteration never takes the last line that the next match's first iteration may want.

Only a grant accepted in the first iteration moves pointers. The port's grant pointer moves to
the slot after the granted one, and the client's accept pointer to the other port. A grant made
to a zero-share client never moves a grant pointer, so a zero-share client is served only in
iterations where no client with a share requests that port. Every pointer resets to zero.

A port has room for reads while its AR queue holds at most three transactions and at most 77
reads are in flight on it. It has room for writes while its AW and W queues hold at most three
lines each and at most 77 writes are in flight on it. A line's AR or AW is valid on its port at
the earliest four cycles after the request handshake. Each port starts at most one read and one
write per cycle.

Bandwidth and bounded wait
^^^^^^^^^^^^^^^^^^^^^^^^^^

When every client keeps both of its VOQs full and the ports are the bottleneck, client c gets
close to s_c / S of the matches of its direction, where S is the sum of the shares of that
direction's clients. The testbench measures each fraction within 0.05 of s_c / S. The
fractions of the larger shares come out slightly low, because a grant that its client refuses
for the other port goes to another client in the second iteration. A client takes at most one
match per cycle, so a client whose share asks for more than one line per cycle gets one.

For a client with a non-zero share the wait is bounded. Count the cycles in which the client
has a line for port p that no match has taken while port p has room for that direction, and in
which no match takes such a line. With share s and N clients of that direction holding a
non-zero share, at most 2 * (16 - s) + N such cycles pass before a match takes one of the
client's lines for port p. This is 33 cycles at most for reads and 32 for writes. The bound
holds while the shares are unchanged, and a client with share zero has none.

The bound follows from the pointer rules. The grant pointer never passes a requesting client's
slot, and every accepted first-iteration grant moves it at least one slot closer. A client that
refuses a port's grant has its accept pointer on that port until it next accepts one of that
port's grants, which moves the grant pointer. So each of the at most 16 - s moves is paid for by
at most one refusal, and each client can refuse once more.

Responses
^^^^^^^^^

The ``rready`` and ``bready`` outputs rise at the first clock edge after the block leaves reset
and stay high.
Each port keeps its read beats and write responses in arrival order and hands each one to the
client in bits 10:8 of its ID, with the tag from bits 7:0. Read beats keep their data, ``resp``
and ``last``. A beat reaches its client at the earliest two cycles after its AXI handshake. When
both ports hold a response for a single-lane client in the same cycle, one of them waits, so the
order of a client's responses from different ports is free, while those from one port stay in
arrival order. The tile fetcher never makes a port wait. Both beats of a read arrive on the same
lane, since a line always uses the same port, and in the same cycle its two lanes may carry beats
of two different reads, one from each port. Read beats of different transactions may interleave as the AXI slave interleaves them. A
read beat whose ID names no read client, or a write response whose ID names no write client, is
outside the AXI protocol like any response with nothing in flight, and its outcome is undefined.

A port has at most 80 reads and 80 writes in flight. A read counts from its match until its
second beat has been handed to the client, and a write until its response has. The 80 reads
cover a 150-cycle round trip at the port's full rate of one beat per cycle with two-beat lines,
and each port's read queue holds 160 beats, so every beat of those reads fits. The 80 writes
cover the same round trip from AW to B at one W beat per cycle, and each port's response queue
holds 80 write responses.

Errors
^^^^^^

Every read beat or write response with ``SLVERR`` or ``DECERR`` is an error. The switch reports
at most one error per cycle, three cycles after its AXI handshake, as ``axi_error_t``: the client,
the response and the byte address of that client's request with that tag. When several arrive in
one cycle, the first of R on port 0, B on port 0, R on port 1 and B on port 1 is reported and the
others are not. Both beats of a read are reported when both carry an error. The response
still goes to its client like any other. The register file keeps the first report, as
described with ``AXI_ERROR``.

Ordering through memory
^^^^^^^^^^^^^^^^^^^^^^^

A client's requests for one port leave in the order they were taken, and two requests for one
line always use the same port. The AXI slave may still complete different IDs in any order,
so the switch orders nothing between transactions. A unit that needs a write to be visible to a
later read waits for the write's response before it issues the read, and the switch delivers that
response only after the handshake on B. Requests of different clients, and reads and writes of
one client, are not ordered by the switch.

Busy and reset
^^^^^^^^^^^^^^

``busy_o`` is high while any request is queued or being matched, any transaction waits for its
AXI handshake or W beats, any read or write is in flight, or any response or error report has not
left the switch. Reset drops every queued request, every pointer and every count.
