Mutants
=======

The mutants are deliberate test bugs. Each is a one-line fault in the RTL that
a named test must catch. A fault is only ever applied to a copy of ``rtl/`` in
a temporary folder, never to the design itself.

The table is ``dv/mutants/table.csv``. Each row gives the unit, the file and
line, whether the line is control logic, the old text, the new text and the
test that must catch it. ``scripts/mutants.py draw`` draws a unit's lines with
``shuf`` from its RTL files, half from control logic and half from the rest,
skipping assertions, declarations and reset branches, and picks each fault from
a fixed list of operators. A unit's rows are drawn when its own tests first
pass, and the table is committed before they are run. A row leaves the table
only when its line is gone or its fault does not build, and later draws only
add rows.

``make mutants`` runs the rows of every unit listed in
``dv/mutants/units.txt`` with ``scripts/mutants.py run``. For each row it copies
``rtl/``, applies the fault, and runs the named test on the copy. A failing test
or the testbench's cycle watchdog kills the mutant. A build error or a
wall-clock time-out is no kill and is reported as such.

Results of the last run are listed in ``doc/known_issues.rst`` where a mutant
survived.
