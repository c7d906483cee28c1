# Hold and setup are repaired once more on the extracted routes, before the fillers go in. The hold
# target is 5 ps, because the repair extracts only the nets it touched and the final extraction
# moved a macro pin's hold slack by that much.
repair_routed_timing -hold_margin 5 -extract_args "-ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules"
