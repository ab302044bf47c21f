Known issues
============

Each line names a missing feature, a failing test or a missed target, with
the reason. Tests listed here still run in ``make test`` and are reported as
known failures. The list of failing make targets is kept in
``dv/known_failing.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Capacity at 3.6 GBaud with a fast transmitter clock
     - The chain carries at most 8 symbols per clock. Above that rate the
       slip gate of ``nsy_tr`` erases 8 symbols at a time (about 5·10^-5 of
       the symbols at +50 ppm). This is a limit of the architecture.
