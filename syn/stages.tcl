# Stage boundaries of the trigger slot

# Each row gives an edge of the table in Stage budget of the Kawau-GBDT design, a unit, and the
# timing endpoints in that unit's netlist that the edge loads: register data pins by instance name,
# and output ports whose far register is loaded at that edge. Patterns are Tcl string match
# patterns on the flattened names that the unit netlist keeps from the RTL. A flop named reg_q[3]
# is matched by reg_q*, and a register of an instance inside the unit by u_instance.*reg_q*.
#
# Every pattern must match at least one endpoint, so a renamed register stops the report instead of
# dropping a stage. Synthesis merges flops with the same input and may name a flop after another
# net that it drives, so a pattern names a register that keeps its own name, and * stands for a
# unit whose registers are all loaded at one edge. kw_feature names its stage registers by edge
# (value_e5), and a registered output is matched by its port name. The leaf registers of kw_tree
# take the name of the first carry-save row (csa_row), which they drive without logic. A port that
# carries fields of two edges (split_o) is counted at the earlier one. kw_front is the front-end
# units synthesized together, both lines' kw_ingress and kw_arbiter included. Its registers are
# named by instance, except the output registers of kw_extract, which take the names of the kw_top
# nets that they drive, and its ingress rows name line A's instance, which line B's mirrors. In kw_front the capture
# data flops of both lines lose their names (data_q), so its E0 row holds the other capture flops,
# which take the same port delay and load the same edge. A
# pattern may list alternatives separated by |, for a register whose name differs between builds,
# and matches the endpoints of all of them. kw_arbiter loads the read side of its line buffers at
# E0, which presents a played beat at its merged edge, and the merge state and the buffer write of
# a captured beat at E1.

# Edges at which each unit has stage registers or ports, one row per unit. Every one of them must
# have a group in the map below and a figure in the unit's table.
set kw_stage_edges {
  kw_ingress {E0 E1}
  kw_arbiter {E0 E1}
  kw_msgsplit {E1}
  kw_extract {E1 E2 E3 E4}
  kw_instcam {E3 E4}
  kw_state {E3 E4 E5 E6 E7}
  kw_feature {E3 E4 E5 E6}
  kw_binner {E5 E6 E7}
  kw_node {E7}
  kw_tree {E7 E8 E9}
  kw_align {E9 E10}
  kw_ctx {}
  kw_csr {}
  kw_front {E0 E1 E2 E3 E4}
}

# E5 comparator lane selects of kw_binner
# The lane select and presence registers of every comparator, inside the kept kw_binner_group rows.
# Change this list when those registers are renamed.
set kw_binner_lane_selects {g_row*.select_lane_q* g_row*.select_present_q*}

# With one tree at the reduced layout build, the leaf registers of kw_tree feed no carry-save row
# and keep their own name (leaf_q).
# The row registers of the state RAM and of the INST_ACT lookup RAM in kw_state sample the same
# address bit, so synthesis merges them and keeps either name.
set kw_stage_map [subst -nocommands -nobackslashes {
  E0 kw_ingress {tvalid_q* data_q* keep_q* last_q* user_q*} {}
  E1 kw_ingress {frame_o* index_q* vlan_q* header_ok_q* ihl_known_q* port_offset_q* checksum_q*
                 address_high_q* group_match_q* filter_pass_q* length_known_q* payload_end_q*
                 live_q* tag_q* start_q* payload_ends_q* end_count_q*} {beat_o*}
  E0 kw_arbiter {g_line*.u_line.out_valid_q* g_line*.u_line.out_index_q*
                 g_line*.u_line.u_buffer.*/raddr_in* g_line*.u_line.u_buffer.*/ren_in} {}
  E1 kw_arbiter {holder_q* holder_line_q* holder_play_q* source_line_q* source_play_q* tag_q*
                 g_line*.u_line.u_buffer.*/wdata_in* g_line*.u_line.u_buffer.*/waddr_in*
                 g_line*.u_line.u_buffer.*/wen_in} {beat_o* gcfg_o*}
  E1 kw_msgsplit {*} {split_o*}
  E1 kw_extract {*entry* u_table.*held_*} {}
  E2 kw_extract {slot_o* key_o*|key_q* select_o* gather_q* count_o*} {}
  E3 kw_extract {field_o*} {slot_o* key_o* select_o*}
  E3 kw_instcam {slot_o*} {}
  E3 kw_state {read_valid_q* read_index_q* read_entry_valid_q* u_act_lookup_ram.read_row_q*|u_state_ram.read_row_q*
               u_state_ram.*/raddr_in* u_state_ram.*/ren_in u_act_lookup_ram.*/raddr_in*
               u_act_lookup_ram.*/ren_in} {}
  E3 kw_feature {*_e3*} {}
  E4 kw_extract {} {field_o*}
  E4 kw_instcam {} {slot_o*}
  E4 kw_state {words_* buy_q* sell_q* slot_q* capture_present_q* capture_value_q*} {}
  E4 kw_feature {*_e4*} {map_o* map_context_o*}
  E5 kw_state {update_valid_q* update_index_q* update_mode_q* update_operand_q*
               update_carry_q*} {slot_o* words_o*}
  E5 kw_feature {*_e5* slot_o*} {}
  E5 kw_binner {$kw_binner_lane_selects map_present_q* g_feature*.lane*} {}
  E6 kw_state {u_pending.*_q*} {}
  E6 kw_feature {} {lane_o* lane_context_o* slot_o*}
  E6 kw_binner {bin_present_q* g_feature*.bin* slot_o* tree_slot_q*|tree_slot_o*} {}
  E7 kw_state {written_valid_q* written_index_q* written_words_q* u_state_ram.*/wdata_in*
               u_state_ram.*/waddr_in* u_state_ram.*/wen_in} {}
  E7 kw_binner {} {bin_o* slot_o* tree_slot_o*}
  E7 kw_node {*bank_even_q* *bank_odd_q*} {}
  E7 kw_tree {csa_row*|leaf_q* slot_leaf_q*} {}
  E8 kw_tree {*sum_q* *carry_q* buy_floor_q* sell_ceiling_q* slot_o*} {}
  E9 kw_tree {} {slot_o*}
  E9 kw_align {m_dec_valid* m_dec_data*} {}
  E10 kw_align {} {m_dec_valid m_dec_data*}
  E0 kw_front {u_ingress_a.tvalid_q* u_ingress_a.keep_q* u_ingress_a.last_q* u_ingress_a.user_q*} {}
  E1 kw_front {u_ingress_a.index_q* u_ingress_a.header_ok_q* u_ingress_a.checksum_q*
               u_ingress_a.start_q* u_ingress_a.payload_ends_q* u_ingress_a.end_count_q*
               u_ingress_a.payload_end_q* u_ingress_a.live_q* u_msgsplit.* u_extract.*entry*
               u_extract.u_table.*held_*} {}
  E2 kw_front {slot_extract* key_request* lane_select* u_extract.gather_q* count_extract*} {}
  E3 kw_front {field_lanes*} {slot_extract* key_request* lane_select*}
  E4 kw_front {} {field_lanes*}
}]

# The deliberate combinational crossings, timed in each unit against the budget that the
# constraints give its side: paths to the producer's output ports and from the consumer's input
# ports.
set kw_crossing_map {
  ingress_to_msgsplit kw_ingress to {beat_end_o*}
  ingress_to_msgsplit kw_arbiter to {beat_end_o*}
  ingress_to_msgsplit kw_msgsplit from {beat_end_i*}
  cam_to_state_ram kw_instcam to {ram_read_o*}
  cam_to_state_ram kw_state from {ram_read_i*}
  node_to_tree kw_node to {dirs_o*}
  node_to_tree kw_tree from {dirs_i*}
  tree_to_align kw_tree to {score_o*}
  tree_to_align kw_align from {score_i*}
}
