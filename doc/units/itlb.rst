=======================
lv_itlb Instruction TLB
=======================

.. sectnum::

Structure
=========

``lv_itlb`` translates the fetch and prefetch addresses of the instruction cache. It has 64
fully associative entries in flops, a register for the privilege mode and satp, a one-entry
walk tracker on the page-table walker (PTW) port, and the f1 answer register. Each entry holds
the fields below. Only the valid bits and the replacement pointer are reset.

========  =====  ==============================================================
Field     Width  Content
========  =====  ==============================================================
Valid     1      Entry in use
VPN       36     VA bits 47:12 of the walked address
ASID      16     ASID of the satp the walk used
Global    1      PTE bit G
Level     2      Page size: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB
PPN       44     Leaf PPN as returned by the walker
U X A     3      PTE bits U, X and A
========  =====  ==============================================================

An entry matches a lookup when it is valid, its VPN equals the looked-up VPN in bits 35 down to
9 x level, and its Global bit is set or its ASID equals the ASID of the current satp. No page is
ever filled twice (section 5), so at most one entry matches.

Ports
=====

The ports are listed below.

======================  ====  =====  =====================================================
Port                    Dir   Width  Description
======================  ====  =====  =====================================================
clk                     in    1      Clock
rst_n                   in    1      Asynchronous reset, active low
lv_tlb_req_valid_f0     in    1      Lookup request in f0
lv_tlb_req_vaddr_f0     in    64     Virtual address
lv_tlb_req_pf_f0        in    1      The lookup is a prefetch probe
lv_tlb_kill_f1          in    1      The lookup in f1 has been flushed
lv_tlb_resp_valid_f1    out   1      Answer for the lookup in f1
lv_tlb_resp_ppn_f1      out   44     PPN of the 4 KiB page that holds the address
lv_tlb_resp_flt_f1      out   2      Fault (``LV_FLT_NONE``, ``LV_FLT_IAF``, ``LV_FLT_IPF``)
lv_tlb_resp_miss_f1     out   1      Prefetch lookup missed, no translation
lv_bred_valid           in    1      Back-end redirect
lv_bred_kind            in    3      Redirect kind, 3 for SFENCE.VMA
lv_bred_priv            in    2      Privilege from the redirect on
lv_bred_satp            in    64     satp from the redirect on
lv_bred_sf_vaddr_valid  in    1      SFENCE.VMA names an address
lv_bred_sf_vaddr        in    64     That address
lv_bred_sf_asid_valid   in    1      SFENCE.VMA names an ASID
lv_bred_sf_asid         in    16     That ASID
lv_ptw_req_*            out   1+130  Walk request (valid, vaddr, satp, priv)
lv_ptw_req_ready        in    1      Walker accepts the request
lv_ptw_resp_*           in    1+56   Walk response (valid, ppn, level, perm, pf, af)
======================  ====  =====  =====================================================

Translation mode
================

The privilege mode and satp are registered from every back-end redirect, whatever its kind, and
apply from the next cycle. Reset sets M mode and satp to zero (Bare). Addresses are translated
when the privilege is S or U and satp.MODE is 8 (Sv39) or 9 (Sv48). Any other MODE value is
treated as Bare.

Lookup
======

Answer
------

A request in f0 is looked up in the same cycle and answered from a register in the next cycle
(f1). The answer stays on the outputs until the next request or a kill. The PPN, fault and miss
outputs carry no meaning while ``lv_tlb_resp_valid_f1`` is low. The outcome of a lookup
is given below. The page PPN of an entry is its leaf PPN with the low 9 x level bits replaced by
the same bits of the VPN.

==============================================  ==========  =============  =====  ====  =========
Case                                            resp_valid  ppn            flt    miss  Walk
==============================================  ==========  =============  =====  ====  =========
No translation, VA[63:56] zero                  1           VA[55:12]      NONE   0     No
No translation, VA[63:56] not zero              1           VA[55:12]      IAF    0     No
Translation, VA not canonical                   1           0              IPF    0     No
Translation, hit, permissions pass              1           Page PPN       NONE   0     No
Translation, hit, permissions fail              1           Page PPN       IPF    0     No
Translation, miss, prefetch                     1           (none)         NONE   1     No
Translation, miss, demand                       0           (after walk)   walk   0     Section 5
==============================================  ==========  =============  =====  ====  =========

A VA is canonical in Sv39 when bits 63:38 are all equal and in Sv48 when bits 63:47 are all
equal. The permission check on a hit uses the current privilege. It fails when X is clear, when
A is clear, when a U-mode fetch meets U clear, or when an S-mode fetch meets U set.

Kill and new requests
---------------------

``lv_tlb_kill_f1`` without a request clears ``lv_tlb_resp_valid_f1`` at the next edge and
abandons the lookup in f1. A request replaces the lookup in f1, answered or not, in the same
way. When a request and a kill come in the same cycle, the kill applies to the old lookup and
the request is looked up. An abandoned lookup is never answered. A walk it started goes on and
fills (section 5).

The kill reaches the unit late in the cycle, because a full flush drives it, so it acts only on
the valid bit, the waiting flag and the walk state. The answer fields also load for a retry or a
walk answer that the kill abandons, with ``lv_tlb_resp_valid_f1`` cleared.

The cache raises the kill for a partial flush one cycle after the flush mask, from a register.
The lookup of a dropped fetch can therefore still be answered in the cycle of the mask, walk
answers included. The cache never delivers that answer to an instruction, because it also
drops the fetch one cycle late (``lv_icache`` datasheet, section Flush, FENCE.I and reset).

Miss and walk
=============

A demand lookup that misses starts a walk at once when no walk is outstanding. Otherwise it
waits in f1 and is looked up again in the first cycle in which no walk is outstanding and there
is no request, no kill and no back-end redirect. The retry can hit an entry filled in the
meantime, and starts a walk if it misses. A walk starts only from a lookup that missed while no
walk was outstanding, and only one walk is outstanding at a time, so a page is never filled
twice.

``lv_ptw_req_valid`` rises in the cycle after the lookup and stays high, with the address, satp
and privilege unchanged, until ``lv_ptw_req_ready`` is seen. The satp and privilege are those in
force at the lookup. While no walk is outstanding, the address, satp and privilege registers
take those of every lookup, so that neither the array answer nor the kill reaches their enable,
and the three outputs carry no meaning while ``lv_ptw_req_valid`` is low. A response is taken in any cycle in which a walk is outstanding. It is
handled as listed below, in order of priority.

==========================================  ==========  ======  ============================
Response                                    Fault       Filled  Note
==========================================  ==========  ======  ============================
Dropped by SFENCE.VMA (section 6)           (none)      No      Not answered
``lv_ptw_resp_af``                          IAF         No
``lv_ptw_resp_pf``                          IPF         No
V clear, W without R, misaligned superpage  IPF         No
Otherwise                                   IPF or      Yes     Permissions as for a hit,
                                            NONE                with the walk's privilege
==========================================  ==========  ======  ============================

A superpage PPN is aligned when its low 9 x level bits are zero. When the lookup that started
the walk is still in f1, the answer is registered and ``lv_tlb_resp_valid_f1`` rises in the
cycle after the response, with the page PPN of the walked address.

A fill takes the lowest-numbered invalid entry. When every entry is valid, it takes the entry
named by a six-bit round-robin pointer, which resets to zero and advances by one on every fill
that uses it. The filled entry is tagged with the ASID of the walk's satp, so a walk that
completes after a satp change fills an entry of the old address space.

SFENCE.VMA
==========

A back-end redirect of kind 3 invalidates the matching entries at the edge of its cycle. The
entries that match are given below. An entry's page contains the address when the address's
VA bits 47:12 equal its VPN in the bits the level compares.

=========  ==========  ============================================================
Address    ASID        Entries invalidated
=========  ==========  ============================================================
not named  not named   Every entry
named      not named   Entries whose page contains the address, global ones included
not named  named       Non-global entries with that ASID
named      named       Non-global entries with that ASID whose page contains the address
=========  ==========  ============================================================

A walk that is outstanding in the cycle of the fence, requested or still waiting for
``lv_ptw_req_ready``, is dropped. So is a response that arrives in that cycle. A dropped
response fills nothing and answers nothing. If the lookup that started the walk is still in f1,
it is looked up again as in section 5 and starts a new walk. A lookup made in the cycle of the
fence uses the entries as they were before it. A walk that starts from that lookup is not
dropped, because its request is issued after the fence.

Reset and same-cycle events
===========================

While ``rst_n`` is low, ``lv_ptw_req_valid`` and ``lv_tlb_resp_valid_f1`` are low and requests
are ignored. The walker shares the reset, so no response from before a reset arrives after it.
The first request after reset is answered in M mode and Bare. The outcome of events that meet in
one cycle is given below.

============================================  ==============================================
Events in one cycle                           Outcome
============================================  ==============================================
Request and kill                              Request looked up, old lookup abandoned
Request and walk response                     Request looked up, response fills only
Kill and walk response                        Response fills only
SFENCE.VMA and walk response                  Response dropped
SFENCE.VMA and request                        Request sees the entries before the fence
Any redirect and request                      Request uses the old privilege and satp
============================================  ==============================================

Timing
======

The latencies are counted from the request in f0 in cycle 0.

========================================  =============================================
Case                                      ``lv_tlb_resp_valid_f1`` high from
========================================  =============================================
Hit, fault found without a walk, Bare     Cycle 1
Demand miss, walker idle                  Cycle after the response (request in cycle 1)
Demand miss, another walk outstanding     Retry in the cycle after the other walk's
                                          response, then as a demand miss
========================================  =============================================

Status
======

Lint with Verilator (``-Wall``) and slang is clean. The only waivers are in the source, each
with its reason. The unit was simulated standalone in the simulator and in Verilator against a
reference translation written from the rules above, with a walker model of random ready and
latency, directed cases for every row of the tables in sections 4 to 7 and random traffic with
remapping, fences, kills and prefetches. That testbench is not part of the regression.
