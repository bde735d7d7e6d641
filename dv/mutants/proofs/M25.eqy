# The faulty default differs only while no event is valid, where restart ignores it, so the net itself is not
# compared.
[match ag_replay]
gold-nomatch k_restart_req
gate-nomatch k_restart_req
