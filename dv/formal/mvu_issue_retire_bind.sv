// Owed-response queue bound into mvu_issue_retire
bind mvu_issue_retire mvu_issue_retire_check u_retire_check (.*);
