# Synthesis only, read after constraints.sdc

# The reset net has no buffer tree before placement, so we cut its recovery and
# removal checks in synthesis. The layout times them after clock tree synthesis.
set_false_path -to [all_registers -async_pins]
