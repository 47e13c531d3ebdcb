.. ============================================================================
.. resolve.rst : route selection and final resolution section
.. ============================================================================

====================================
Route Selection and Final Resolution
====================================

1. Design
=========

Two units close the lookups. Route selection (``bw_route_sel``) sits behind
the LPM and the EM tables and chooses the route that ECMP expands. Final
resolution (``bw_resolve``) sits at ``T_FINAL`` behind ECMP and the delayed
ACL result, applies the ACL action and any exception or table error, and
writes the result. Neither holds a table or stalls.

Route selection adds no cycle to the route path. The EM result and the
metadata arrive one cycle before the LPM result (``t_em``), and every row of
the priority that does not depend on the LPM hit is settled and registered
in that cycle. In the cycle of the LPM result (``t_route``, which is also
``T_ECMP``) a two-input select takes the LPM route or the registered one,
and ECMP addresses its member banks from the outcome in the same cycle.
Final resolution has a latency of one cycle (``LAT_FINAL``).

Both units receive the key-build metadata (``bw_meta_t``) delayed to their
stage by the top level.

2. Ports
========

The ports of route selection are listed below.

===============  =====  ====================  =====================================================
Port             Dir    Type                  Description
===============  =====  ====================  =====================================================
``clk``          in     logic                 Clock
``rst_n``        in     logic                 Asynchronous reset, active low
``meta_i``       in     ``bw_meta_t``         Key-build metadata, one cycle ahead of ``slot_i``
``em_i``         in     ``bw_em_out_t``       Host and flow hits, routes and error, with ``meta_i``
``slot_i``       in     ``bw_slot_t``         Slot leaving the LPM
``lpm_i``        in     ``bw_lpm_out_t``      LPM hit, route and error
``slot_o``       out    ``bw_slot_t``         ``slot_i``, same cycle
``route_o``      out    ``bw_route_sel_t``    Route, source and header error, same cycle
===============  =====  ====================  =====================================================

The ports of final resolution are listed below.

=================  =====  ====================  ==========================================
Port               Dir    Type                  Description
=================  =====  ====================  ==========================================
``clk``            in     logic                 Clock
``rst_n``          in     logic                 Asynchronous reset, active low
``slot_i``         in     ``bw_slot_t``         Slot leaving ECMP
``meta_i``         in     ``bw_meta_t``         Key-build metadata
``ecmp_i``         in     ``bw_ecmp_out_t``     Next hop, group, member and route error
``acl_i``          in     ``bw_acl_out_t``      ACL hit, rule, action, QoS, next hop, error
``res_valid_o``    out    logic                 ``slot_i.hdr`` 1 cycle later
``res_version_o``  out    logic                 ``slot_i.version`` 1 cycle later
``res_o``          out    ``bw_result_t``       Result, valid with ``res_valid_o``
``stat_o``         out    ``bw_stat_evt_t``     Counter event, valid with ``res_valid_o``
=================  =====  ====================  ==========================================

3. Route selection
==================

The first row of the table below that applies gives the route and its
source. ``meta_i`` and ``em_i`` are those of the header, taken one cycle
before its ``slot_i`` and ``lpm_i``.

=====================================  ===============  =====================
Condition                              route            src
=====================================  ===============  =====================
``meta_i.exc`` nonzero                 zero (invalid)   SRC_NONE
``em_i.flow_hit``                      flow_route       SRC_FLOW
``em_i.host_hit``                      host_route       SRC_HOST
``lpm_i.hit``                          lpm route        SRC_LPM
``meta_i.vrf_default.valid``           vrf_default      SRC_DEFAULT
otherwise                              zero (invalid)   SRC_NONE
=====================================  ===============  =====================

``route_o.err`` is the LPM or EM error with dbe set and the lower bank
number, or zero when neither has one. It is reported in every row.

4. Final resolution
===================

The result is formed by the first rule of the table below that applies.
port, epoch and hash always come from ``meta_i``, and rsvd is zero. Fields
that a rule does not name are zero.

====  =============================  ==============================================
Rule  Condition                      Result
====  =============================  ==============================================
1     ``meta_i.kb_dbe``,             action punt, exc 16 (ECC), ecc_bank the lowest
      ``ecmp_i.err.dbe`` or          bank number among the set errors
      ``acl_i.err.dbe``
2     ``meta_i.exc`` nonzero         action ``meta_i.exc_action``, exc and
                                     exc_inner from ``meta_i``, qos
                                     ``meta_i.def_qos``
3     ``acl_i.hit``                  action, qos and rule from ``acl_i``, rule_v 1,
                                     route fields from ``ecmp_i``
4     otherwise                      action ``meta_i.def_action``, qos
                                     ``meta_i.def_qos``, route fields from
                                     ``ecmp_i``
====  =============================  ==============================================

The route fields are route_src, nh_v, nh, ecmp_v, group and member. In rules
3 and 4 two adjustments follow in order. A redirect sets nh_v and replaces nh
with ``acl_i.nh`` after a hit, or with ``meta_i.def_nh`` otherwise. A permit
or mirror whose nh_v is then clear becomes a punt, which covers a header with
no route and an ECMP group with no valid member.

5. Counter event
================

``stat_o`` carries one event per result to the counters. Its fields are
listed below.

========  ====================================================
Field     Value
========  ====================================================
valid     ``res_valid_o``
exc       exc of the result
rule_hit  Rule 3 of section 4 applied
rule      rule of the result
action    action of the result
========  ====================================================

A header punted for a table error or an exception therefore never counts
toward a rule.

6. Verification
===============

The unit testbench ``dv/unit/resolve/tb_resolve.sv`` drives both units with
random slots and compares every output with a model written from sections 3
to 5. Its cases are listed below.

=========  ==============================================================
Case       Content
=========  ==============================================================
tables     Every row of the route table with each combination of LPM and
           EM errors, including equal bank numbers. Every combination of
           the three error sources, exception, ACL hit, all eight action
           codes and next hop valid, with random remaining fields
random     Random inputs of every kind, with bubbles and maintenance slots
=========  ==============================================================
