# Hold repair with a margin right after CTS, for units with many flop-to-macro paths that need
# hold buffers: what routing adds is then left to a short repair after global route.
repair_timing -hold -hold_margin $::env(ILX_CTS_HOLD_MARGIN) -verbose
detailed_placement
check_placement -verbose
