Known issues
============

Each line names an open item and its reason. Features that are specified but
not built come first, then failing tests and missed targets, then weaknesses
found by review.

Not built
---------

- The trellis quantizer is not built and not yet specified bit for bit, so an
  encode descriptor with the TCQ quantizer is refused with a descriptor error.
  TCQ streams are decoded.
- The rate controller (``scp_rc``) is not built. Every block is coded at the
  frame's initial QP, which the specification's rate control would change at
  row starts.
- The cap check and the tail escape are not built in the encoder. The tail flag
  is always coded as 0, and a tile that outgrows its slot is cut at the cap
  with the cap-overflow status. The decoder handles the escape.
- The rate shadow in ``scp_ctx`` belongs to the trellis and is not built.
- A write error is recorded in the frame status only. The tile status bit for
  a write error is not set for encoder tiles, because the packer does not track
  which tile a failed burst belonged to.

Failing tests and missed targets
--------------------------------

The list of tests that fail and do not fail ``make test`` is
``dv/tests/known_failing.txt``. Each entry there has its reason.

Review weaknesses
-----------------

- The testbench's reference for a test is the C model, and the model and the
  RTL were written from the same specification. A shared misreading of the
  specification would not show. Unit testbenches of ``scp_bace``, ``scp_bin``,
  ``scp_bacd`` and ``scp_tcq`` carry independent behavioural references, written
  from the same specification.
- Byte flips inside a substream can decode to other legal levels with no
  error, because the format has no check bits. The decoder then stays within
  its region and the next tile is correct.
