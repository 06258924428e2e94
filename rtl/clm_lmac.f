-F pkg/pkg.f
-F lib/lib.f
-F top/top.f
