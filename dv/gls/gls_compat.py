# Loaded ahead of a unit test module on a netlist
from cocotb.types import Logic

# Icarus gives every one-bit port as a scalar, while Verilator gives a one-bit vector port of the RTL
# as an array, so the unit tests read such a port with to_unsigned(). int() raises on X and Z as
# to_unsigned() does.
if not hasattr(Logic, "to_unsigned"):
    Logic.to_unsigned = lambda self: int(self)
