Known issues
============

Each line names a missing feature, a failing test or a known weakness, with
its reason. A release has none of the first two kinds.

Missing features
----------------

* Garbage collection (``cfl_gc``) is not built. No superblock returns to the
  free pool, so the drive takes about 30,000 units of writes at the test
  geometry before the host stream stops at the GC reserve and writes wait
  for good. The top-level tests stay below that.
* The host-held map (``cfl_hmap``) is not built. HMREAD always takes the
  plain read path and counts under ``FALLBACK_DISABLED`` even with
  ``HOST_MAP_EN`` set, EXPORT and DEACTIVATE answer UNSUPPORTED, the staged
  key and nonce are never used, and ``STATUS`` shows the key state as
  rotating after a write of ``CTRL.ROTATE`` because nothing takes the
  request.
* Program failure handling is not built. A failed program is counted, but
  its units are not placed again and the superblock is not retired. Host
  units of the failed die group still get their CAS, so the L2P then points
  at a unit that failed. This is known data corruption under a program
  failure, and the allocator asserts in simulation that none occurs.
* A failed map page program (``fail`` in the writeback done report) is only
  asserted never to occur in the map unit.
* The superblock state table, the marks for retirement, and the ports that
  give freed superblocks back to the pool and erase counts to GC are not
  built. They come with garbage collection.
* A superblock's last die group is padded only when something waits on it,
  not when the superblock must close.
* The counters of GC, of the host-held map fallbacks other than the disabled
  reason and of map-loss clearing count nothing, because their events cannot
  happen yet.
* Line and branch coverage, formal proofs and synthesis at full size
  (``make synth``) are not set up yet. They join once every unit runs at the
  top level.

Targets not measured
--------------------

* The host-mapped read rate, the random-write throughput and write
  amplification, and the export time of the requirements are not measured,
  because GC and the host-held map are missing.
* At full size, 16 GC slots allow roughly a quarter of the GC bandwidth that
  eight dies need, which bounds full-size random-write throughput.

Open review cases
-----------------

* At full size, GC of randomly written data may write more map pages than it
  frees (every relocation and every host write to a cold segment dirties a
  different segment, and each eviction writes a 4-unit map page). This is
  assessed with the garbage collector.
