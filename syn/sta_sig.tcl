# ============================================================================
# sta_sig.tcl
# Pre-placement timing of the signature matcher
# ============================================================================

# Rows of the per-stage table, as in sta.tcl. A register belongs to the stage
# that it closes, so each row times the logic in front of its registers. The
# macro pins of the pilot and entry tables close P1 and E1. A unit's last
# register takes the name of the output port that it drives.
set top_stages {
  {Inputs to I0}        {u_frontend?i0_* u_frontend?credit* u_frontend?in_packet_q*}
  {I0 to I1}            {u_frontend?*}
  {I1 to H1}            {u_hash?h1_*}
  {H1 to H2}            {u_hash?h2_*}
  {H2 to H3}            {u_hash?h3_* u_hash?hash_o* u_hash?key_valid_o*}
  {H3 to P0}            {u_index?*_p0_q* u_index?*count_q*}
  {P0 to P1}            {u_index?*u_macro/* u_index?*pilot_p1_q* u_index?*pilot_mem_q*
                         u_index?*_p1_q* u_index?*sel_q*}
  {P1 to M0}            {u_index?*_m0_q*}
  {M0 to M1}            {u_index?*_m1_q*}
  {M1 to M2}            {u_index?*_m2_q* u_index?index_o* u_index?lookup_valid_o*}
  {Index table port}    {u_index?*}
  {M2 to E0}            {u_verify?*_e0_q*}
  {E0 to E1}            {u_verify?*u_macro/* u_verify?*_e1_q* u_verify?*sel_q*}
  {E1 to C1}            {u_verify?*_c1_q*}
  {C1 to C2}            {u_verify?*_c2_q* u_verify?hit_o* u_verify?id_o*}
  {Verify table port}   {u_verify?*}
  {C2 to R}             {u_events?u_store?* u_events?head_*}
  {R to O}              {u_events?evt_* u_events?count_q*}
  {Delay lines}         {*_delay*}
  {Register block}      {u_csr?*}
  {Reset synchronizer}  {u_reset_sync?*}
}

source [file join [file dirname [info script]] sta.tcl]
