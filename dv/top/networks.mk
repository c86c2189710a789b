# Directed and random networks on the net test, every layer boundary against the C model

NET_RANDOM_SINGLE := 101 102 103 104 105 106 107 108
NET_RANDOM_PAIRS := 109_110 111_112 113_114

TESTS += test-top-net-conv5-a test-top-net-conv5-b test-top-net-pool test-top-net-wide \
	test-top-net-acc $(NET_RANDOM_SINGLE:%=test-top-net-random-%) \
	$(subst _,-,$(NET_RANDOM_PAIRS:%=test-top-net-random-%))

test-top-net-conv5-a:
	@$(RUN_TEST) top_net_conv5_a bash dv/top/run.sh net +model0=conv5_s11 +model1=conv5_s21 +hops=1
test-top-net-conv5-b:
	@$(RUN_TEST) top_net_conv5_b bash dv/top/run.sh net +model0=conv5_s12 +model1=conv5_s22 +hops=1
test-top-net-pool:
	@$(RUN_TEST) top_net_pool bash dv/top/run.sh net +model0=pool +model1=pruned +hops=1
test-top-net-wide:
	@$(RUN_TEST) top_net_wide bash dv/top/run.sh net +model0=wide +hops=1
test-top-net-acc:
	@$(RUN_TEST) top_net_acc bash dv/top/run.sh net +model0=acc +model1=dense +hops=1

$(NET_RANDOM_SINGLE:%=test-top-net-random-%): test-top-net-random-%:
	@$(RUN_TEST) top_net_random_$* bash dv/top/run.sh net +model0=random_$* +hops=2

test-top-net-random-109-110:
	@$(RUN_TEST) top_net_random_109_110 bash dv/top/run.sh net +model0=random_109 +model1=random_110 +hops=1
test-top-net-random-111-112:
	@$(RUN_TEST) top_net_random_111_112 bash dv/top/run.sh net +model0=random_111 +model1=random_112 +hops=1
test-top-net-random-113-114:
	@$(RUN_TEST) top_net_random_113_114 bash dv/top/run.sh net +model0=random_113 +model1=random_114 +hops=1
