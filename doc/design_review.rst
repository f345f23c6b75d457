===========================
Henna-FIB design review
===========================

.. sectnum::

Result
======

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and later by a second reading of the plan against
the requirements. Every fault they could show with a failing case is listed
below with its severity, the fix taken into the architecture, and the test or
run that covers it. A test named here but not yet in the regression is marked
as planned, and its state is given in the known-issues list.

================================= ======== =============================== ===============================
Failing case                      Severity Fix                             Test or run
================================= ======== =============================== ===============================
A next-hop write in a free bank   high     LIVE writes wait for every LIVE ``nh_reuse_hammer`` and
performed before an earlier                write of earlier commands       ``ecmp_resize`` (planned)
delete's level-16 write in a
hammered bank, giving an
adjacency of no version
Adding /0 left chunk headers      high     headers rank by length, with    ``default_flap`` (planned)
without a route unfilled                   ``valid`` 0 below every length
A range read missed a queued      high     planner reads wait on queued    ``dependent_pairs`` (planned)
link, so a modify overwrote a              and in-flight writes to the
new pivot                                  same word
Overlapped walks copied a stale   high     read records and restarts,      ordering pipeline model;
leaf into a new chunk header               splits and pushes run alone     ``dense_overlap`` (planned)
Whole-pool sweeps broke the       high     pushes follow inheriting-pivot  ``modify_rate``,
modify rate                                word masks with a frontier      ``default_change`` (planned)
                                           FIFO
A free-list upset let two parents high     SECDED on free lists, popped    ``alloc`` unit test;
share one chunk                            IDs checked against metadata    ``freelist_upset`` (planned)
A double-bit error in a free      medium   the scrubber rewrites double    ``free_chunk_double``
chunk could never be cleared               errors in free chunks, live     (planned)
                                           ones stay until reload
A scrub write-back restored an    high     writes to a word with a         ``array`` unit test;
older word over a cleaning write           read-modify-write in flight     ``scrub_churn`` (planned)
                                           are held
Reclamation cleaning was not      high     dirty-word masks, cleaning      ``insert_after_collapse``
budgeted under hammering                   below command writes            (planned)
FIFOs assumed two-port RAMs       medium   single-port macros with         ``cmd_axi`` unit test;
                                           arbitrated push and pop         full-size synthesis (planned)
A hammered single-bit error       medium   reports compared with pending   ``scrubber`` unit test;
flooded the error log                      repairs and the last logged     ``hammered_upset`` (planned)
                                           address
A lookup combined an old          high     rule 7: next-hop, group and     ``nh_reuse_hammer`` (planned);
next-hop index with a reused               bucket writes wait 32 cycles    ordering message model
next-hop entry                             after earlier LIVE writes to
                                           arrays read sooner
An add failed with NO_SPACE while medium   the add waits when free plus    ``insert_after_collapse``
a freed chunk was still being              reclaiming chunks suffice       (planned)
cleaned
The /0 change needed two passes   high     the /0 status is decided from   ``default_change`` measurement
of 16,384 reads, over 32,000               the root header, so one pass    (planned)
cycles against 20,000                      suffices (about 18,700 cycles)
A prefix hidden by longer         medium   status follows visible          ``hidden_prefix`` (planned)
prefixes was reported absent               entries, a hidden prefix
                                           changes nothing and returns OK
IPv4 lookups blocked bank 0 of    medium   IPv4 tables occupy no bank at   ``lookup`` unit test;
the IPv6 levels, breaking the              levels 40 to 64                 ``modify_rate_v6`` (planned)
IPv6 modify rate
An uncorrectable metadata record  high     not built yet: the push must    planned with deep header
met during a header push left              rebuild the record from the     pushes
stale routes                               chunk's 64 words and continue
================================= ======== =============================== ===============================
