+incdir+rtl/include
+incdir+rtl/hash
rtl/hash/sch_hash_key.v
rtl/hash/sch_hash_bucket.v
rtl/hash/sch_hash.v
