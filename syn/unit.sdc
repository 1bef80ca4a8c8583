# A unit's slot output feeds the next units, where one bit of the book's
# slot reaches 136 inputs. Alone, a unit is synthesized against that load on
# its slot, so that the whole design timed as written from the unit
# netlists finds the slot's drivers sized for it.
set_load 120.0 [get_ports -quiet slot_o*]
