-f ${MR_ROOT}/dv/checkers/mr_front.f
-f ${MR_ROOT}/dv/checkers/mr_issue.f
-f ${MR_ROOT}/dv/checkers/mr_pack.f
-f ${MR_ROOT}/dv/checkers/mr_rel.f
-f ${MR_ROOT}/dv/checkers/mr_rx.f
-f ${MR_ROOT}/dv/checkers/mr_resp.f
-f ${MR_ROOT}/dv/checkers/mr_txport.f
-f ${MR_ROOT}/dv/checkers/mr_lane.f
