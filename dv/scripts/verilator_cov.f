--coverage-line
--coverage-user
../coverage/tb_off.vlt
