large -GROWS=2 -GCOLS=2 -DLNY_TB_FLAT_MESH -DLNY_TB_NEW +mesh=2x2 +seed=61 +test=stale_response
large -GROWS=2 -GCOLS=2 -DLNY_TB_FLAT_MESH -DLNY_TB_NEW +mesh=2x2 +seed=62 +test=aged_request
large -GROWS=2 -GCOLS=2 -DLNY_TB_FLAT_MESH -DLNY_TB_NEW +mesh=2x2 +seed=51 +test=late_answer
