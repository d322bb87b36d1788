rtl/checkers/pbr_eb2_checker.sv
rtl/checkers/pbr_fifo_checker.sv
rtl/checkers/pbr_sequencer_checker.sv
rtl/checkers/pbr_report_ingest_checker.sv
rtl/checkers/pbr_response_checker.sv
rtl/checkers/pbr_audit_checker.sv
rtl/checkers/pbr_ingress_checker.sv
rtl/checkers/pbr_egress_port_checker.sv
rtl/checkers/pbr_egress_checker.sv
rtl/checkers/pbr_symbol_resolver_checker.sv
rtl/checkers/pbr_control_checker.sv
rtl/checkers/pbr_commit_group_checker.sv
rtl/checkers/pbr_static_check_checker.sv
rtl/checkers/pbr_order_book_checker.sv
rtl/checkers/pbr_ram_1r1w_checker.sv
rtl/checkers/pbr_ram_flops_checker.sv
rtl/checkers/pbr_reference_checker.sv
rtl/checkers/pbr_reference_quote_checker.sv
rtl/checkers/pbr_sequencer_formal_props.sv
rtl/checkers/pbr_response_formal_props.sv
rtl/checkers/pbr_lifecycle_checker.sv
rtl/checkers/pbr_pair_table_checker.sv
rtl/checkers/pbr_throttle_checker.sv
rtl/checkers/pbr_verdict_checker.sv
rtl/checkers/pbr_book_free_list_checker.sv
rtl/checkers/pbr_egress_arbiter_checker.sv
rtl/checkers/pbr_control_events_checker.sv
rtl/checkers/pbr_stp_checker.sv
rtl/checkers/pbr_hierarchy_checker.sv
rtl/checkers/pbr_hierarchy_level_checker.sv
rtl/checkers/pbr_hierarchy_formal_props.sv
rtl/checkers/pbr_top_checker.sv
rtl/checkers/pbr_mass_cancel_checker.sv
