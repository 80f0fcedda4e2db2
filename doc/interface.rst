Grenoble-FIB interface specification
====================================

Grenoble-FIB is a two-lane longest-prefix-match engine for IPv4 and IPv6
with 1,024 VRFs per family. Each lane takes one 400-bit key per clock and
returns one 128-bit result per clock, in order, after a fixed latency. You
install routes, next hops and ECMP groups with commands on a 128-bit
command stream, and the block answers every command with one completion.
The 32-bit AXI4-Lite port holds identity, status, error, interrupt and
configuration registers. There is one clock and one synchronous,
active-high reset.

Two builds come from one source, with the same ports. The route build
(``ACL_EN = 0``, file list ``rtl/gr_fib_route.f``) does route lookups only.
The route-ACL build (``ACL_EN = 1``, file list ``rtl/gr_fib_acl.f``) also
classifies every lookup against up to 32,768 ACL rules and counts the hits
of each rule. In the route build every lookup is permitted, and ACL,
tuple and counter commands complete as unsupported.

Ports
-----

All streams follow AXI4-Stream rules: a transfer happens in a cycle where
``tvalid`` and ``tready`` are both high, and a source holds ``tvalid`` and
its data until the transfer.

==================  =========  =====  ==========================================
Port                Direction  Width  Description
==================  =========  =====  ==========================================
clk                 in         1      Clock, 384 MHz
rst                 in         1      Synchronous reset, active high
key0_tvalid         in         1      Lane 0 key valid
key0_tready         out        1      Lane 0 key ready
key0_tdata          in         400    Lane 0 key
key1_*              ...        ...    Lane 1 key, same as lane 0
res0_tvalid         out        1      Lane 0 result valid
res0_tready         in         1      Lane 0 result ready
res0_tdata          out        128    Lane 0 result
res1_*              ...        ...    Lane 1 result, same as lane 0
cmd_tvalid          in         1      Command beat valid
cmd_tready          out        1      Command beat ready
cmd_tdata           in         128    Command beat
cmd_tlast           in         1      Last beat of a command
cpl_tvalid          out        1      Completion valid
cpl_tready          in         1      Completion ready
cpl_tdata           out        128    Completion, one beat per command
s_axil_*            in/out     32     AXI4-Lite slave, 12-bit byte address
irq                 out        1      Interrupt, active high, level
==================  =========  =====  ==========================================

The AXI4-Lite port has the usual AW, W, B, AR and R channels
(``s_axil_awaddr``, ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_bresp``,
``s_axil_araddr``, ``s_axil_rdata``, ``s_axil_rresp`` and their valid and
ready signals) and no protection signals.

Lookups
-------

Key format
~~~~~~~~~~

=========  ===================  ===========================================
Bits       Field                Notes
=========  ===================  ===========================================
127:0      Destination address  IPv4 in bits 31:0, upper bits ignored
255:128    Source address       IPv4 in bits 159:128
265:256    VRF                  0 to 1,023
266        Family               0 for IPv4, 1 for IPv6
282:267    Source port
298:283    Destination port
306:299    Protocol
312:307    DSCP
315:313    Priority             802.1Q priority, default traffic class
331:316    Packet length        Used by the route-ACL build only
399:332    Reserved             Ignored
=========  ===================  ===========================================

Result format
~~~~~~~~~~~~~

=========  ============  ==================================================
Bits       Field         Notes
=========  ============  ==================================================
1:0        Status        0 miss, 1 hit, 2 deny
2          ECMP          The route pointed at an ECMP group
3          ACL hit       A rule matched (always 0 in the route build)
6:4        Traffic       Key priority, unless a rule remarks it
7          Default       The VRF default route matched
15:8       Length        Matched prefix length, 0 for the default
31:16      Next hop      Resolved next-hop index
47:32      ACL rule      Matching rule identifier (0 in the route build)
59:48      Group         ECMP group, when bit 2 is set
63:60      Reserved      0
127:64     Next-hop      64-bit data of the resolved next hop
=========  ============  ==================================================

For a miss and for a deny, bits 2, 7, 15:8, 31:16, 59:48 and 127:64 are
zero. The group field is also zero for a hit that did not go through a
group.

Lookup semantics
~~~~~~~~~~~~~~~~

A lookup takes the longest installed prefix of the key's VRF and family
that contains the destination address. An IPv4 lookup uses address bits
31:0 and an IPv6 lookup bits 127:0. If no prefix longer than /0 matches,
the VRF default (the /0 route) is used when one is installed, with length 0
and the default flag set. Otherwise the result is a miss.

A route's target is a next hop or an ECMP group. For a next hop, the result
carries its index and its 64-bit data. For a group, one of its 128 buckets
is chosen by the flow hash, and the bucket's next hop is returned with the
ECMP flag and the group number. A group without members gives a miss.

The traffic class is the key's priority field, unless an ACL rule
remarks it (see ACL classification below).

ACL classification
~~~~~~~~~~~~~~~~~~

In the route-ACL build every lookup is also matched against the visible
ACL rules, in parallel with the route walk. A rule matches a key when every
one of these holds:

- the key's VRF and family equal the rule's;
- the leading ``source length`` bits of the key's source address equal the
  rule's source prefix, and likewise for the destination (an IPv4 rule
  compares address bits 31:0 only, and a length of 0 matches every
  address);
- source port low <= key source port <= source port high, and likewise for
  the destination port;
- the protocol, DSCP and priority each equal the rule's, unless the rule
  marks that field as any.

Among the matching visible rules the one with the highest rank wins, and
between equal ranks the lower rule identifier wins. Which table holds a rule
does not matter. The winner's action is applied as follows.

==========  ===========================================================
Action      Effect on the result
==========  ===========================================================
Permit      The route result, unchanged
Deny        Status deny. Bits 2, 7, 15:8, 31:16, 59:48 and 127:64 are 0
Redirect    The rule's target replaces the route's target before the
            ECMP bucket read, so it may name a next hop or a group. The
            status is hit even if no route matched, in which case the
            length and the default flag are 0. A group with no members
            gives a miss
Remark      The route result, with the rule's traffic class
==========  ===========================================================

Every action sets the ACL hit bit and returns the rule identifier in bits
47:32, also with a miss. With no matching rule the ACL hit bit and the rule
field are 0, the lookup is permitted and the traffic class is the key's
priority. For every action except Remark the traffic class is the key's
priority.

Each lookup that matches a rule adds one packet and its key's packet length
in bytes to that rule's counters (see Counter read). A lookup whose ACL
result is a deny is counted as well.

Flow hash
~~~~~~~~~

The flow hash is a CRC-32 with polynomial 0x04C11DB7 over the 320-bit
vector ``{vrf zero-extended to 16 bits, family zero-extended to 8 bits,
destination address, source address, source port, destination port,
protocol}``, taken from its most significant bit down. The CRC register
starts at the value of HASH_SEED. For each input bit b, the register is
shifted left by one and XORed with the polynomial when ``b`` differs from
the register's bit 31 before the shift. There is no reflection and no
final XOR. The CRC is then rotated right by HASH_ROTATE bits, and its low
7 bits select the bucket.

Every bit of both address fields enters the hash as presented, also for
IPv4, so give IPv4 keys zero upper address bits if flows must hash alike.

The CRC is linear in its input, so changing the seed only XORs a constant
into the hash, and every flow moves by the same amount. If you chain two
routers with the same bucket bits, the first router's choice correlates
with the second's, and the second can send every flow to one member. Give
successive routers HASH_ROTATE values whose 7-bit windows do not overlap
(for example 0, 7 and 14).

Latency, ordering and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A key accepted in cycle t gives a result whose ``tvalid`` is first high in
cycle t + 86, when the lane's result queue is empty. The latency is the
same for both lanes, both families and both builds. Each lane returns its results in
the order of its keys. The two lanes are independent.

Each lane has a result queue of 128 entries and a two-entry intake buffer.
A key leaves the intake buffer only when a queue slot is reserved for it,
so a key is never dropped. When the result sink holds ``tready`` low, the
queue fills, then the intake buffer, and ``key_tready`` drops. A lane with
a stalled result port therefore accepts 130 keys beyond the results it has
returned. With the sink ready in every cycle and keys offered in every cycle,
each lane accepts a key and presents a result in every cycle. ``tready`` of
a key port never depends on its ``tvalid`` in the same cycle.

Reset and initialization
------------------------

Reset discards every lookup, command and completion in flight. It does not
clear the route tables. The ``rst`` port reaches the units through a
registered tree of ``RESET_STAGES`` = 4 stages (package ``gr_pkg``), so
the units follow ``rst`` 4 cycles late. Cycle 0 is the first rising edge
of ``clk`` at which ``rst`` is sampled low. The units are held in reset
through cycle 3 and run from cycle 4. A ``rst`` pulse of one cycle resets
the whole block.

Each leaf of the tree resets one group of about ``RESET_LOADS`` = 32
register bits (package ``gr_pkg``). A unit with more reset registers takes
several leaves. Every leaf is at the same depth, so all units leave reset
in the same cycle.

While ``rst`` is high and in cycles 0 to 3 every ready and valid of the
block is low: ``key0_tready``, ``key1_tready``, ``cmd_tready``,
``res0_tvalid``, ``res1_tvalid``, ``cpl_tvalid`` and the AXI4-Lite
``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid``. No port
accepts or presents a transfer in these cycles, and ``irq`` is low as
well. The ports close in the first cycle in which ``rst`` is high, before
the units see the reset.

=============  ===========  ===========  ==============================
Cycle          ``rst``      Units        Ports
=============  ===========  ===========  ==============================
Before 0       high         reset 4      closed
                            cycles
                            later
0 to 3         low          in reset     closed
4 on           low          initialize   AXI4-Lite open, keys and
                                         commands once initialized
=============  ===========  ===========  ==============================

The AXI4-Lite port accepts a transfer from cycle 4, also during
initialization. Initialization starts in cycle 4, when the units leave
reset. The block clears the VRF root table and the ECMP member counts and
initializes its allocator, and in the route-ACL build it also clears every
ACL slot, stash entry and rule counter. Until it ends ``key0_tready``,
``key1_tready`` and ``cmd_tready`` stay low, and ``res*_tvalid`` and
``cpl_tvalid`` stay low. STATUS bit 0 goes high when initialization is
done. In the route build with the shipped pool sizes ``cmd_tready`` is
first high at the rising edge of cycle 4,101 and ``key0_tready`` and
``key1_tready`` at that of cycle 4,102, counted from cycle 0 above, so the
first command beat and the first keys can be taken in these cycles. In the
route-ACL build each opens one cycle later (4,102 and 4,103), because the
rule engine reports its initialization done only when the last write of its
directory sweep has landed.
Initialization never ends later than cycle 6,500.

After initialization every VRF is empty (every lookup is a miss), no ECMP
group has members and the next-hop table holds unknown data. In the
route-ACL build no rule is installed or staged, the committed generation is
0, every tuple register reads 0 (IPv4, lengths 0, every field wildcard) and
every rule counter is 0. Registers
return to their reset values.

Commands
--------

A command is one or more 128-bit beats, and ``cmd_tlast`` marks its last
beat. Every command gets exactly one completion, and it never leaves
before the command's last beat has been taken, even when an error is
found at an earlier beat. Beat 0 of every command
carries the opcode in bits 7:0 and a tag in bits 23:8, which the
completion returns. Bits 31:24 of beat 0 and every bit not listed below
are reserved and ignored.

=======  ===================  =====  ==========================================
Opcode   Command              Beats  Fields
=======  ===================  =====  ==========================================
0x01     Route add            2      Beat 0: VRF [41:32], family [42],
                                     length [50:43], target ECMP flag [51],
                                     target index [67:52]. Beat 1: prefix
                                     [127:0], IPv4 in [31:0], upper bits
                                     ignored
0x02     Route delete         2      As route add, with the covering target in
                                     [67:51] and the covering length in [75:68]
0x10     Next-hop write       2      Beat 0: index [47:32]. Beat 1: data [63:0]
0x11     ECMP bucket write    1      Group [43:32], bucket [50:44],
                                     next hop [66:51]
0x12     ECMP member add      1      Group [43:32], next hop [59:44]
0x13     ECMP member remove   1      Group [43:32], next hop [59:44]
0x14     ECMP member          1      Group [43:32], old next hop [59:44],
         replace                     new next hop [75:60]
0x20     Barrier              1      None
0x30     ACL rule insert      4      See ACL rule insert below
0x31     ACL rule delete      1      Rule identifier [55:40]
0x32     ACL commit           1      None
0x33     ACL discard          1      None
0x34     ACL tuple            1      Table [36:32], tuple [59:40] in the
                                     ACL_TUPLE layout
0x40     Counter read         1      Rule identifier [55:40]
=======  ===================  =====  ==========================================

In the route build the commands 0x30 to 0x34 and 0x40 complete as
unsupported whatever their beat count.

A route target with the ECMP flag set names group ``index[11:0]``, and
``index`` must be below 4,096. Prefix bits beyond the length are ignored.
When a delete's covering length is 0, its covering ECMP flag and index are
ignored and never checked.

Completion format
~~~~~~~~~~~~~~~~~

=========  ==========  ====================================================
Bits       Field       Notes
=========  ==========  ====================================================
15:0       Tag         From the command
23:16      Opcode      From the command
31:24      Code        Error code, 0 for success
32         No change   A route delete found nothing to change
36:33      Level       Level that ran out for a pool-full error, else 0
47:37      Reserved    0
127:48     Data        Counter read: packet count in [79:48] and byte count
                       in [127:80]. 0 for every other command
=========  ==========  ====================================================

Error codes
~~~~~~~~~~~

Every command that fails has no effect on the tables. An error completion
also updates ERR_LOG and ERR_COUNT and sets IRQ_STATUS bit 0.

====  ==============  ========================================================
Code  Name            Condition
====  ==============  ========================================================
0     None            Success
1     Bad opcode      Unknown opcode. Beats up to TLAST are discarded
2     Bad frame       TLAST came earlier or later than the opcode's beat
                      count. Beats up to TLAST are discarded, so the stream
                      is back in step at the next beat
3     Bad field       Route length above 32 (IPv4) or 128 (IPv6), a delete
                      whose covering length is not below its length (for
                      lengths above 0), an ECMP target index of 4,096 or
                      more (except in the ignored covering target of a
                      delete whose covering length is 0), or an ACL field
                      out of range (see the ACL commands)
4     Reserved        Not returned
5     Pool full       A node or run pool ran out after one wait for
                      reclamation. Level gives the level. Nothing is
                      published and every block is returned
6     Unsupported     ACL, tuple or counter command in the route build
7     Not found       ACL rule delete of an identifier that is not
                      present or whose delete is staged already
8     Table full      ACL insert that fits neither bucket nor a path of
                      at most 64 moves while its table's stash is full
9     Stage full      ACL insert or delete with 64 changes staged already
10    Not member      ECMP remove or replace of a next hop that is not a
                      member
11    Group full      ECMP member add to a group with 128 members
12    Member exists   ECMP replace whose new next hop is already a member
13    Rule exists     ACL insert of a rule identifier that is present
14    Table busy      ACL tuple change of a table that holds a live or
                      staged rule
====  ==============  ========================================================

The checks are made in this order: opcode, frame, fields. A command with a
bad opcode or a bad frame gets the tag and opcode of its beat 0.

Ordering of commands
~~~~~~~~~~~~~~~~~~~~

Commands are dispatched in stream order to their engines: routes to the
route rebuilder, next-hop and ECMP commands to the next-hop engine, and in
the route-ACL build rule, commit, discard and tuple commands to the rule
engine and counter reads to the counter engine.
Commands to one engine complete in order. A command that fails can complete
ahead of earlier commands. Commands to different engines can overlap and
complete in either order. A barrier holds every later command until every
earlier command has completed, and then completes itself. If
you need a next-hop write to be in place before a route that uses it is
added, put a barrier between them.

A command that changes what lookups see completes only after every lookup
admitted before its last table write has made its last table read. A
result that still carries a deleted route can wait in a result queue after
the completion, but it read its next hop before the completion, so you can
rewrite that next hop or group at once.

The completion queue holds 16 completions. When ``cpl_tready`` is low and
the queue is full, the engines stop and ``cmd_tready`` eventually drops. No
completion is lost.

Route commands
~~~~~~~~~~~~~~

A route add installs or replaces the route of one {VRF, family, prefix,
length}. Adding a prefix that is installed replaces its target. A route
delete removes one route. Because the block keeps no list of routes, you
give the delete the target and length of the longest installed route that
covers the deleted one (the covering length 0 means the VRF default, or
nothing if the VRF has no default). A delete that finds no entry of its
length completes successfully with the no-change bit set. That is the case
for a prefix that was never added, and also for an installed prefix whose
every address is covered by longer installed routes, because no lookup can
reach it.

A length of 0 adds or deletes the VRF default. Deleting the default of a
VRF that has none completes with the no-change bit set.

A route command of about 960 cycles on average is the design target for
/16 to /24 IPv4 and /32 to /48 IPv6 changes on a loaded table.

A route change copies only the nodes on the path to its prefix, at most
sixteen nodes with their run blocks. The nodes below the prefix keep their
places, and the leaves in them that the change replaces are rewritten
where they are. A short prefix added or deleted above a loaded VRF (for
example 2000::/3 over a full IPv6 VRF) therefore succeeds whenever the
pools can hold the path, however many nodes lie below it. Such a command
takes longer, in proportion to the number of nodes below the prefix.

Next-hop commands
~~~~~~~~~~~~~~~~~

A next-hop write replaces the 64-bit data of one next hop. Routes and
buckets refer to next hops by index, so a write changes the result of every
route that reaches that index.

ECMP groups
~~~~~~~~~~~

There are 4,096 groups of 128 buckets. Each group has a member count,
which is 0 after initialization. The members of a group are the distinct
next hops in its buckets while its count is above 0. Member order is the
order in which the members first appear when the buckets are read from 0
to 127, taken before the command changes any bucket. The commands change
buckets as follows, and only as follows.

Member add (group, m)
   If the group is empty, all 128 buckets get m. If m is already a member,
   the command succeeds with the no-change bit set. If the group has 128
   members, it fails with Group full. Otherwise, with n members before the
   add and q = floor(128 / (n + 1)), two passes over the buckets from 0 to
   127 give m exactly q buckets. The first pass moves a bucket to m while m
   has fewer than q buckets and the bucket's member holds more than q + 1.
   The second pass moves a bucket to m while m has fewer than q buckets and
   the bucket's member holds exactly q + 1. Every old member ends with q or
   q + 1 buckets.

Member remove (group, m)
   If m is not a member, the command fails with Not member. If m is the
   only member, the group becomes empty (lookups through it miss) and its
   buckets are left as they are. Otherwise, with q = floor(128 / (n - 1))
   where n counts m, the buckets of m are handed out from 0 to 127. Each
   goes to the first remaining member, in member order, that holds fewer
   than q buckets, or, when every member holds q or more, to the first that
   holds exactly q.

Member replace (group, old, new)
   If old is not a member, the command fails with Not member. If new is
   already a member, it fails with Member exists. Otherwise every bucket of
   old gets new.

Bucket write (group, bucket, m)
   If the group is empty, all 128 buckets get m and the group has one
   member. Otherwise the one bucket gets m, and the member count becomes
   the number of distinct next hops in the 128 buckets.

ACL commands
~~~~~~~~~~~~

The route-ACL build holds 32 tuple tables. Each table is a two-way cuckoo
table of 144 buckets per way with 4 slots per bucket, plus a stash of 16
entries, so a table holds at most 1,168 rules and all tables together at
most 37,376 rules. The stash entries are flip-flops in the classifier
(``gr_acl``), where both lanes compare them. The rule engine writes them
one entry at a time with the latency of a bucket write, keeps only the
state of each entry, and reads a whole entry through a registered read
port of the classifier. Rule identifiers run from 0 to 32,767, and each is
present at most once in the whole block.

Tuples
   Each table has a tuple: a family, a source length, a destination
   length, and whether the protocol, the source port and the destination
   port are exact. A rule goes into a table whose tuple it fits. Its family
   must equal the tuple's, its source and destination lengths must be at
   least the tuple's, and where the tuple makes a field exact the rule must
   give that field exactly (a protocol not marked any, or a port range whose
   low and high are equal). Rules that give longer prefixes or more exact
   fields than the tuple are allowed. Several tables may have one tuple.

   The tuple selects what is hashed. Rules that agree on the hashed fields
   (the VRF, the family, the prefixes cut to the tuple's lengths and the
   exact fields) share one pair of buckets, so at most 8 of them fit in the
   buckets and the rest go to the stash. A rule stays in the stash until it
   is deleted, or until a discard drops its staged insert. Spread such
   rules over tables or make more of their fields exact.

   The ACL tuple command sets the tuple of one table. It fails with Bad
   field if a length exceeds 32 (IPv4) or 128 (IPv6), and otherwise with
   Table busy while the table holds a live or staged rule. A rule whose
   delete is staged still counts, and a staged insert that was deleted
   again does not. Either failure changes nothing.

Staging and commit
   Inserts and deletes are staged. A staged insert is invisible to lookups
   and a staged delete leaves its rule visible, until an ACL commit makes
   every staged change visible in one cycle. A lookup sees either every
   change of a commit or none of them. At most 64 changes can be staged at
   once. An insert or delete beyond that fails with Stage full and changes
   nothing. A commit or discard empties the list.

   The staged list holds one entry per successful insert or delete, also
   when a delete removes a staged insert. A commit or discard therefore
   reports a change (no-change bit clear) whenever the list is not empty,
   even if such a pair leaves no slot to rewrite.

   An ACL commit completes after every lookup admitted before its visible
   switch has made its last table read, so you can reuse a next hop or
   group that only deleted rules referred to as soon as the commit
   completes. A commit with nothing staged completes with the no-change bit
   set and leaves the committed generation as it is.

   An ACL discard drops every staged change instead: staged inserts leave
   the tables and their identifiers become absent, and staged deletes
   become plain live rules again. It always succeeds, needs no free slot,
   and completes before the next command is taken. A discard with nothing
   staged completes with the no-change bit set.

ACL rule insert (0x30)
   Four beats. The rule is staged into the given table.

   ====  =========  ================================================
   Beat  Bits       Field
   ====  =========  ================================================
   0     36:32      Table, 0 to 31
   0     55:40      Rule identifier, below 32,768
   0     71:56      Rank, the higher wins
   0     73:72      Action: 0 permit, 1 deny, 2 redirect, 3 remark
   0     74         Redirect target ECMP flag
   0     90:75      Redirect target index, below 4,096 for a group
   0     93:91      Remark traffic class
   0     105:96     VRF
   0     106        Family, 0 for IPv4
   1     127:0      Source prefix, IPv4 in [31:0], upper bits
                    ignored
   2     127:0      Destination prefix, IPv4 in [31:0], upper bits
                    ignored
   3     7:0        Source length
   3     15:8       Destination length
   3     31:16      Source port low
   3     47:32      Source port high
   3     63:48      Destination port low
   3     79:64      Destination port high
   3     87:80      Protocol
   3     88         Protocol is any
   3     94:89      DSCP
   3     95         DSCP is any
   3     98:96      Priority
   3     99         Priority is any
   ====  =========  ================================================

   Prefix bits beyond the lengths are ignored. The target fields are
   ignored unless the action is redirect, and the traffic class unless it
   is remark. The insert fails with Bad field for a rule identifier of
   32,768 or more, a length above the family's maximum, a port range whose
   low is above its high, a redirect to a group of 4,096 or more, or a rule
   that does not fit its table's tuple. It fails with Rule exists when the
   identifier is present (installed, or staged as an insert or a delete),
   with Stage full as above, and with Table full when neither bucket, nor
   a path of at most 64 moves, nor the stash has room. The checks are made
   in this order, and the first that fails gives the code. Each of these
   failures changes nothing.

   The engine first tries the rule's two buckets. If both are full it
   moves rules along a path of at most 64 moves, each rule to its other
   bucket, never picking a slot twice. If the path ends without a free
   slot, the last rule moved out goes to the stash. A rule is always
   written to its new place before its old place is overwritten, so a
   lookup during the moves finds every rule at least once. Moves never
   change what a lookup returns.

   A move relocates one rule that is already in the table, and the write
   of the new rule is not counted. A moved rule keeps its state, so a
   staged insert or delete stays staged in its new place. Only a slot in
   the free state takes a rule, so the slot of a staged delete is reused
   only after the commit. Which free slot a rule takes and which rules a
   path moves are chosen by the engine and are not specified.

ACL rule delete (0x31)
   Stages the delete of the rule with this identifier. It fails with Bad
   field for an identifier of 32,768 or more, with Not
   found when the identifier is absent or its delete is already staged,
   and otherwise with Stage full as above. Deleting a rule whose insert is still
   staged removes the staged insert at once, and the identifier is absent
   from then on. This takes one entry of the staged list, the same as any
   other delete. The slot of a staged delete is reused only after the
   commit, and that of a staged insert whose rule is deleted before the
   commit is free at once.

Counter read (0x40)
   Returns the packet and byte counts of one rule identifier since its
   previous counter read (or since initialization), and restarts them from
   0. It fails with Bad field for an identifier of 32,768 or more.
   Counters belong to identifiers, not to installed rules: a delete or an
   insert does not clear them, so read the counter before you give an
   identifier to a new rule.

   The counts are 32 bits of packets and 48 bits of bytes, modulo 2^32 and
   2^48. Read each active rule at least once in 2^32 of its packets (5.5
   seconds at the full lookup rate of both lanes on one rule). No increment
   is lost or counted twice, whatever the lookup rate: each one appears in
   exactly one counter read. A read includes every increment of the
   lookups whose results left the block before the read was accepted, and
   may include increments of lookups admitted before the read completes.
   A counter read completes within 16 cycles of its dispatch when the
   completion queue has room.

The rule engine takes one command at a time, in order. A commit switches
the committed generation in one write and then, like a discard, rewrites
every slot on the staged list to a plain live or free state before the
engine takes the next command, which takes at most 5 cycles per staged
change. An insert takes at most 1,200 cycles, including 64 moves. A
delete or a tuple command takes at most 300 cycles before the drain, and a
commit or a discard at most 330.

The engine's own times are counted from the cycle after it accepts a
command to the first cycle in which it offers the completion. In the table,
m is the number of moves and n the number of staged-list entries.

======================================  ================================
Command                                 Cycles
======================================  ================================
Insert into a free slot of its buckets  11
Insert with m moves, m up to 64         16 + 13m, so 848 for 64 moves
Insert that fails with Table full       At most 522
Insert that fails an earlier check      6
Delete                                  8
Commit or discard of n entries          At most 3 + 5n, so 323 for 64
Commit or discard with nothing staged   1
Tuple                                   2
======================================  ================================

A command offers its completion only from the cycle in which its last
bucket or stash write lands in the tables, so a lookup admitted after the
completion sees every change of the command, and the next command is
accepted only after that cycle. The times above hold at the shipped bucket
write latency of 3 and control-copy read latency of 3. At a write latency L
above 3, an insert that succeeds, a delete and a commit or discard take up
to L - 3 more cycles.

After reset the rule engine clears its rule directory, and its command
ready rises in cycle 4,102.

What a lookup sees during an update
-----------------------------------

A lookup that overlaps a route command returns the longest match for its
own address either before or after the command, never a mix of the two.
Lookups for different addresses can switch from the old to the new match
in different cycles while the command runs, so a lookup admitted later
can return the old match for its address while an earlier one already
returned the new match for another.

A lookup reads the VRF default and the level-0 node once, in one word,
and it reads each deeper node through the pointer it found one level up.
It reads exactly one leaf word for its address. The rebuilder writes the
new nodes on the path into free memory and makes them visible with one
write. Below the prefix it rewrites the replaced leaf words in place, and
it writes each of them once, after every new node on the path has been
written. Blocks that the publishing write replaced are reused only after
every lookup that might hold a pointer to them has made its last table
read.

After a command changes a VRF default, the next route command in any VRF
writes nothing that lookups can see, neither in place nor by publishing,
until every lookup admitted before the default write has made its last
table read. This keeps a lookup that read the old default from meeting a
newer leaf further down.

A lookup reads one ECMP bucket and one next-hop entry, each once. A lookup
that overlaps a next-hop write or an ECMP command sees the old or the new
value of each entry it reads. It can see the old bucket and the new data
of the next hop in it, which is why reuse of a next hop should wait for
the completion of the command that stopped referring to it.

Whether a group has members is decided in the cycle in which the lookup
reads the bucket, and a group gains its first member only after all of
its buckets hold that member. A lookup through a group that is being
filled by its first member therefore misses or returns the new member,
and never a next hop that the group's buckets held before. A lookup
through a group whose last member is being removed returns that member or
misses.

In the route-ACL build a lookup samples the two buckets of every table,
the stash and the committed generation in one cycle, four cycles after
the key is admitted. It therefore sees every rule either before or after
any single write, and the rules of a commit all at once, because the
commit writes the generation only after its staged bucket writes have
reached the lane copies. A rule that is being moved may be found in two places in one
cycle, and the result is the same.

At full size a table read of a lookup returns a write presented two or more
cycles before it, and the old word for a write presented in the same or
the previous cycle (section "Table RAMs"). The ACL stash is written in
the same cycle as the buckets and compared in the cycle in which the
bucket tiles are sampled, so it follows the same rule.

Table RAMs
----------

Each table RAM takes its write and read latencies from its size, as
``ram_1r1w_lat``, ``ram_pack_lat``, ``ram_sp_lat``, ``ram_1r1w_rd_lat``
and ``ram_pack_rd_lat`` in ``gr_ram_pkg`` work them out. With a write
latency W and a read latency R, a write presented in cycle t updates the
array at the end of cycle t + W - 1. A read presented in cycle u samples
the array at the end of cycle u + min(R, W) - 1, before any write that
updates the array at that edge, and its data arrives in cycle u + R. The
read therefore returns every write presented up to cycle
u - 1 - (W - min(R, W)) and none presented later. The RAMs of the shipped
build come in the following kinds.

============================================  =======  =======  ===============
RAM                                           Write    Read     Writes returned
                                              latency  latency  to a read in
                                                                cycle u
============================================  =======  =======  ===============
Flops (an array of at most 4,096 bits)        1        1        Up to u - 1
Flat array of at most 32 tiles                1        1        Up to u - 1
Flat packed array of more than one tile row   2        1        Up to u - 2
Single-port flat array at write latency 2     2        2        Up to u - 1
Tree of tile groups, two-port                 3        2        Up to u - 2
Tree of tile groups, two-port                 3        3        Up to u - 1
Tree of tile groups, single-port              3        3        Up to u - 1
============================================  =======  =======  ===============

A flat array of packed banks (``gr_ram_1r1w_pack``) with more than one tile
row registers its bank enables once per tile row, which adds a cycle to
its writes. A two-port tree reads in 2 cycles when its read request
reaches one cluster of at most 32 groups, or comes as one copy per
cluster. Every lane read of the shipped build is of that kind. A read
given as one copy to a tree of several clusters passes the cluster
registers and takes 3 cycles. The node free lists of the allocator read
at their write latency of 3. A register in a read tree gives a read
latency above the write latency, and no RAM of the shipped build has one.
Every copy of a table takes the largest write latency of its copies, so
that all copies are written in the same cycle. A copy of 1 to 32 tiles in
a table of latency 3 is therefore a tree of one group, and a single-port
copy in a table of latency 2 is a flat array with one input stage.
Without ``GR_ASAP7_MACROS`` every RAM is built from flops and keeps the
latencies of its tile mapping. The fixed lookup latency of 86 cycles, and
the ACL bucket write and control read latencies of 3 that the rule
engine's command times assume, follow from these values at full size. "Timing on ASAP7" gives the latency of every
RAM (section "RAM latencies") and the structure of the trees (section
"RAM tile trees").

Registers
---------

Registers are 32 bits wide at byte addresses. Address bits 1:0 are
ignored. Writes honour the byte strobes. An unmapped address reads 0 and
answers SLVERR, and a write to one is ignored and answers SLVERR.

=============  ================  ======  ======================================
Address        Name              Access  Contents
=============  ================  ======  ======================================
0x000          ID                RO      0x47524642
0x004          VERSION           RO      0x00010000
0x008          BUILD             RO      [0] ACL_EN, [15:8] levels (16),
                                         [23:16] stride (8), [31:24] IPv4
                                         levels (4)
0x00C          SIZES             RO      [7:0] next-hop bits (16), [15:8]
                                         group bits (12), [23:16] VRF bits
                                         (10), [31:24] bucket bits (7)
0x010          STATUS            RO      [0] initialization done, [1] root
                                         table cleared, [2] ECMP counts
                                         cleared, [3] allocator ready, [4] a
                                         command is in flight, [5] ACL slots
                                         cleared, [6] rule counters cleared
                                         (5 and 6 read 1 in the route build)
0x014          ERR_LOG           RO      Last error: [7:0] code, [15:8]
                                         opcode, [31:16] tag
0x018          ERR_COUNT         RO      Error completions, saturating
0x020          IRQ_STATUS        RW1C    [0] error completion, [1] completion
                                         queued
0x024          IRQ_ENABLE        RW      [1:0], reset 0
0x030          HASH_SEED         RW      CRC start value, reset 0
0x034          HASH_ROTATE       RW      [4:0] CRC rotation, reset 0
0x040          EPOCH             RO      [2:0] current epoch, [31:16] limbo
                                         entries in use
0x044          EPOCH_INFLIGHT0   RO      Lookups in flight in epochs 0 to 3,
                                         8 bits each, epoch 0 in [7:0]
0x048          EPOCH_INFLIGHT1   RO      Epochs 4 to 7
0x050          LOOKUPS0          RO      Keys accepted on lane 0, wraps
0x054          LOOKUPS1          RO      Keys accepted on lane 1, wraps
0x058          COMMANDS          RO      Completions sent, wraps
0x060          ACL_STATE         RO      [0] committed generation, [15:8]
                                         staged changes, [31:16] rule
                                         identifiers present. 0 in the route
                                         build
0x100 + 8 L    NODE_USED[L]      RO      Nodes in use at level L (0 to 15).
                                         Reads 0 at level 0, which has no
                                         node pool
0x104 + 8 L    RUN_USED[L]       RO      Run words in use at level L, in
                                         whole buddy blocks
0x180 + 4 L    RESERVE[L]        RO      Delete reserve held at level L:
                                         [15:0] nodes, [31:16] run words.
                                         Full at 1 node (0 at level 0)
                                         and 511 words
0x200 + 4 t    ACL_TUPLE[t]      RO      Tuple of ACL table t (0 to 31):
                                         [7:0] source length, [15:8]
                                         destination length, [16] family,
                                         [17] protocol exact, [18] source
                                         port exact, [19] destination port
                                         exact. Set by the ACL tuple
                                         command. 0 in the route build
=============  ================  ======  ======================================

``irq`` is high in every cycle that follows a cycle in which some bit is
set in both IRQ_STATUS and IRQ_ENABLE, and low otherwise. Writing 1 to an IRQ_STATUS bit clears it. Blocks in use
count blocks that are allocated or waiting in limbo.

A HASH_SEED or HASH_ROTATE write applies to every key that leaves the
intake buffer after the write response. A key that waits in the intake
buffer at that time can use either value.

Registers other than the read-only identity, build and size registers
reset to 0. A write to a read-only register is ignored and answers OKAY.
