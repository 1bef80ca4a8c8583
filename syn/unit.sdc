# A unit's outputs feed other units, where one slot bit can reach about a
# hundred inputs. Alone, a unit is synthesized against that load, so that
# its output drivers are sized for the design they sit in and the whole
# design can be timed as written from the unit netlists.
set_load 60.0 [all_outputs]
