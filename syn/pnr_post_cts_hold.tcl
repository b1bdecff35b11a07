# Hold repair with margin after CTS, for units whose macros clock from a long leaf wire: once
# routed, that wire delays the macro clock further, and repair after global route is slow.
repair_timing -hold -hold_margin $::env(ILX_CTS_HOLD_MARGIN) -verbose
detailed_placement
check_placement -verbose
